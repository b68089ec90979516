// Legal inputs at the edges of the specification

// ---------------------------------------------------------------------------
// Init steps with codes that the scheduler never uses

task automatic test_legal_init_codes();
  int codes[7] = '{`SL_CMD_RD, `SL_CMD_WR, 11, 12, 13, 14, 15};
  int step_wait = 2;
  longint access;
  bit [31:0] data;

  apply_reset();
  phy_ready <= 1;
  repeat (4) @(posedge clk);
  configure_models();
  for (int i = 0; i < 7; i++) begin
    bit [31:0] word = 0;
    word[`SL_INIT_CMD] = codes[i];
    word[`SL_INIT_RANK_MASK] = 1;
    csr_write(`SL_CSR_INIT_STEP0 + i * `SL_INIT_STEP_STRIDE, word);
    csr_write(`SL_CSR_INIT_STEP0 + i * `SL_INIT_STEP_STRIDE + 4, step_wait);
  end
  csr_write(`SL_CSR_INIT_CFG, 7);

  // Run the table
  u_ddr0.command_log.delete();
  u_ddr1.command_log.delete();
  u_ddr0.init_any_code = 1;
  u_ddr1.init_any_code = 1;
  u_ddr0.log_on = 1;
  u_ddr1.log_on = 1;
  csr_write(`SL_CSR_CTRL, 32'h2);
  access = u_apb.last_access_cycle;
  csr_poll(`SL_CSR_STATUS, 32'h3, 32'h1);
  u_ddr0.log_on = 0;
  u_ddr1.log_on = 0;
  u_ddr0.init_any_code = 0;
  u_ddr1.init_any_code = 0;

  // Step k on slot 0 of both subchannels in cycle w + 4 + k x (WAIT + 1)
  for (int sc = 0; sc < 2; sc++) begin
    int size = sc ? u_ddr1.command_log.size() : u_ddr0.command_log.size();
    check(size == 7, $sformatf("%0d commands during init on subchannel %0d, expected 7", size, sc));
    for (int i = 0; i < size && i < 7; i++) begin
      longint expected_t = access + 4 + i * (step_wait + 1);
      int t = sc ? u_ddr1.command_log[i].t : u_ddr0.command_log[i].t;
      int cmd = sc ? u_ddr1.command_log[i].cmd : u_ddr0.command_log[i].cmd;
      int cs = sc ? u_ddr1.command_log[i].cs : u_ddr0.command_log[i].cs;
      int payload = sc ? u_ddr1.command_log[i].payload : u_ddr0.command_log[i].payload;
      bit ab = sc ? u_ddr1.command_log[i].ab : u_ddr0.command_log[i].ab;
      int addr = sc ? u_ddr1.command_log[i].addr : u_ddr0.command_log[i].addr;
      $display("[tb] init step %0d on subchannel %0d: command %0d cs %0d at cycle %0d (w + %0d)",
               i, sc, cmd, cs, t, t - access);
      check(cmd == codes[i] && cs == 1 && payload == 0 && !ab && addr == 0, $sformatf(
            "init step %0d on subchannel %0d: command %0d cs %0d ab %0d addr 0x%0h payload 0x%0h, expected command %0d cs 1 and the rest 0",
            i,
            sc,
            cmd,
            cs,
            ab,
            addr,
            payload,
            codes[i]
            ));
      check(t == expected_t, $sformatf(
            "init step %0d on subchannel %0d in cycle %0d, expected %0d", i, sc, t, expected_t));
    end
  end

  // The block still works
  csr_read(`SL_CSR_STATUS, data);
  check(data[`SL_STATUS_INIT_DONE] && !data[`SL_STATUS_INIT_BUSY], $sformatf(
        "STATUS 0x%08h after init", data));
  csr_write(`SL_CSR_CTRL, 32'h1);
  begin
    sl_tb_burst w = write_burst(0, 40'h2000, 1);
    sl_tb_burst r;
    wait_done(w);
    r = read_burst(0, 40'h2000, 1);
    wait_done(r);
    check_line_read(r, merged_line(0, w), 0, "line after the init");
  end
  wait_idle();
  check_port_counters(6'h01);
endtask

// ---------------------------------------------------------------------------
// Masters reset together with the block

// Reset from a chosen cycle on. The masters go low on the same edge as rst_n and leave reset one
// cycle before it, as apply_reset does.
task automatic hold_reset(int cycles);
  rst_n <= 0;
  bfm_rst_n <= 0;
  u_ddr0.controller_reset();
  u_ddr1.controller_reset();
  @(posedge clk);
  check(!s_apb_psel && !s_apb_penable && !s_axi0_awvalid && !s_axi0_wvalid && !s_axi0_arvalid,
        "a master valid or psel high at the edge that samples rst_n low");
  repeat (cycles - 1) @(posedge clk);
  model.fw_reset();
  model.clear_counters();
  bfm_rst_n <= 1;
  @(posedge clk);
  rst_n <= 1;
endtask

// One line through the block after the reset
task automatic line_after_reset(bit [39:0] where);
  sl_tb_burst w = write_burst(0, where, 1);
  sl_tb_burst r;
  wait_done(w);
  check(w.resp == 0, $sformatf("write after the reset answered %0d", w.resp));
  r = read_burst(0, where, 1);
  wait_done(r);
  check_line_read(r, merged_line(0, w), 0, "line written after the reset");
  wait_idle();
  check_port_counters(6'h01);
endtask

// AW held back, four W beats in the port's W queue and the fifth waiting, then reset with every
// valid of the port low at the edge that samples rst_n low
task automatic test_legal_reset_axi();
  sl_tb_burst w;
  int taken = 0;
  int waited = 0;
  apply_reset();
  boot();

  u_axi0.aw_wait = 1 << 30;
  w = new(0, 1, 40'h40_0000, 7, 5, 1, 8'h35);
  w.fill_random();
  submit(w);
  do begin
    @(posedge clk);
    if (s_axi0_wvalid && s_axi0_wready) taken++;
    waited++;
  end while (!(taken == 4 && s_axi0_wvalid && !s_axi0_wready) && waited < 1000);
  check(taken == 4 && s_axi0_wvalid && !s_axi0_wready, $sformatf(
        "%0d W beats taken ahead of the AW, the fifth never waited", taken));
  check(!s_axi0_awvalid, "AW presented although held back");

  // The port's BFM drops its valids at the edge after it sees its reset
  bfm_rst_n <= 0;
  @(posedge clk);
  check(s_axi0_wvalid && !s_axi0_wready,
        "fifth W beat no longer waiting in the cycle before reset");
  hold_reset(12);
  check(w.dropped && !w.done, "the cut write was answered");

  // The stale W beats are gone: a new write takes only its own data
  boot();
  line_after_reset(40'h40_0000);
endtask

// APB read of ID cut by a reset after its first access cycle, with psel and penable low at the
// edge that samples rst_n low
task automatic test_legal_reset_apb();
  bit [31:0] data;
  apply_reset();
  boot();

  @(posedge clk);
  u_apb.psel <= 1;
  u_apb.penable <= 0;
  u_apb.pwrite <= 0;
  u_apb.paddr <= `SL_CSR_ID;
  u_apb.pstrb <= 0;
  @(posedge clk);
  u_apb.penable <= 1;
  @(posedge clk);
  check(s_apb_psel && s_apb_penable && !s_apb_pready, "first access cycle of the ID read not seen");
  u_apb.psel <= 0;
  u_apb.penable <= 0;
  u_apb.paddr <= 0;
  hold_reset(12);

  boot();
  csr_read(`SL_CSR_ID, data);
  check(data == `SL_ID_VALUE, $sformatf("ID 0x%08h after the reset", data));
  line_after_reset(40'h41_0000);
endtask

// ---------------------------------------------------------------------------
// A timing set above the latency table's

sl_tb_burst legal_writes[$];
sl_tb_burst legal_stream_reads[$];

task automatic legal_random_source(int port, longint stop);
  while (cycle < stop) begin
    bit write = $urandom_range(99, 0) < 10;
    int len = $urandom_range(3, 0);
    bit [39:0] addr = {$urandom} % (40'd1 << 30);
    sl_tb_burst b;
    while (port_outstanding(port) >= 6) @(posedge clk);
    addr[4:0] = 0;
    if (addr[11:0] + 32 * (len + 1) > 4096) addr[11:0] = 4096 - 32 * (len + 1);
    b = new(port, write, addr, len, 5, 1, $urandom);
    if (write) begin
      b.fill_random();
      legal_writes.push_back(b);
    end else begin
      b.streaming = port < 4;
      if (b.streaming) legal_stream_reads.push_back(b);
    end
    submit(b);
    if ($urandom_range(3, 0) == 0) @(posedge clk);
  end
endtask

task automatic test_legal_urgent_timing();
  int cycles = 8000;
  int forced;
  int refsb;
  longint stop;
  void'($value$plusargs("CYCLES=%d", cycles));
  tim_value[4] = 32'h3478_0006;
  ref_cfg = 32'h0000_0413;
  apply_reset();
  boot();
  forced = forced_refreshes(0);
  refsb  = u_ddr0.ref_sb_count + u_ddr1.ref_sb_count;
  legal_writes.delete();
  stop = cycle + cycles;
  fork
    legal_random_source(0, stop);
    legal_random_source(1, stop);
    legal_random_source(2, stop);
    legal_random_source(3, stop);
    legal_random_source(4, stop);
    legal_random_source(5, stop);
  join
  wait_idle();

  // Every written burst reads back
  foreach (legal_writes[i]) begin
    while (port_outstanding(5) >= 8) @(posedge clk);
    void'(read_burst(5, legal_writes[i].addr, legal_writes[i].len));
  end
  wait_idle();

  $display(
      "[tb] streaming requests %0d, worst AR-to-first-R latency %0d cycles, latency table at the programmed timing %0d cycles (192 at reset values)",
      model.streaming_count, model.streaming_worst, stream_table_sum());
  refsb  = u_ddr0.ref_sb_count + u_ddr1.ref_sb_count - refsb;
  forced = forced_refreshes(0) - forced;
  $display("[tb] %0d writes read back, %0d REFsb, %0d of them forced", legal_writes.size(), refsb,
           forced);
  check(model.streaming_count > 0, "no streaming request measured");
  check(legal_writes.size() > 0, "no write in the run");
  check(forced > 0, "no forced REFsb during the run");
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// Map written while disabled, with bursts waiting at the arbiter

// First column command of a subchannel to one line, -1 when there is none
function automatic longint first_column(int sc, int cmd, bit [30:0] fold);
  int size = sc ? u_ddr1.trace.size() : u_ddr0.trace.size();
  for (int i = 0; i < size; i++)
  if (sc ? (u_ddr1.trace[i].cmd == cmd && u_ddr1.trace[i].fold == fold) :
      (u_ddr0.trace[i].cmd == cmd && u_ddr0.trace[i].fold == fold))
    return sc ? u_ddr1.trace[i].t : u_ddr0.trace[i].t;
  return -1;
endfunction

task automatic test_legal_map_disabled();
  bit [39:0] where = 40'h12_3440;
  int order[$];
  int old_sc, new_sc;
  bit [30:0] old_fold, new_fold;
  longint t_wr, t_rd;
  bit [31:0] map_cfg = 0;
  sl_tb_burst w, r, r2;
  bit [511:0] written;
  int columns[2];

  apply_reset();
  boot(0);
  u_ddr0.trace_on = 1;
  u_ddr1.trace_on = 1;

  // Two bursts wait at the arbiter
  w = new(2, 1, where, 1, 5, 1, 8'h42);
  w.fill_random();
  submit(w);
  repeat (20) @(posedge clk);
  r = new(3, 0, where, 1, 5, 1, 8'h43);
  submit(r);
  wait_accepted(w);
  wait_accepted(r);
  check(w.t_accept >= 0 && r.t_accept >= 0, "write or read not accepted while disabled");
  repeat (20) @(posedge clk);
  check(!w.done && !r.done, "burst answered while disabled");

  // Another permutation of line bits 0 to 29 and random hash masks
  old_sc   = model.map.subchannel(where[39:6]);
  old_fold = model.map.fold(where[39:6]);
  for (int i = 0; i < 30; i++) order.push_back(i);
  do order.shuffle(); while (order[0] == model.map.select[0] && order[14] == model.map.select[14]);
  foreach (order[i]) model.map.select[i] = order[i];
  model.map.select[30] = 30;
  model.map.select[31] = 31;
  foreach (model.map.hash_bg[i]) model.map.hash_bg[i] = $urandom;
  foreach (model.map.hash_ba[i]) model.map.hash_ba[i] = $urandom;
  model.map.row_bits = 16;
  model.map.rank_en = 1;
  new_sc = model.map.subchannel(where[39:6]);
  new_fold = model.map.fold(where[39:6]);
  $display("[tb] line 0x%0h: subchannel %0d fold 0x%08h before, subchannel %0d fold 0x%08h after",
           where[39:6], old_sc, old_fold, new_sc, new_fold);
  $display("[tb] new selects (SC, RANK, BG0 to BG2, BA0, BA1, COL0 to COL6, ROW0 to ROW15): %p",
           order);
  for (int i = 0; i < 8; i++) csr_write(`SL_CSR_MAP_SEL0 + 4 * i, model.map.select_register(i));
  for (int i = 0; i < 3; i++) csr_write(`SL_CSR_HASH_BG0 + 4 * i, {14'd0, model.map.hash_bg[i]});
  for (int i = 0; i < 2; i++) csr_write(`SL_CSR_HASH_BA0 + 4 * i, {14'd0, model.map.hash_ba[i]});
  map_cfg[`SL_MAP_CFG_ROW_BITS] = 16;
  map_cfg[`SL_MAP_CFG_RANK_EN]  = 1;
  csr_write(`SL_CSR_MAP_CFG, map_cfg);
  csr_write(`SL_CSR_CTRL, 32'h1);
  wait_done(w);
  wait_done(r);
  check(w.resp == 0, $sformatf("waiting write answered %0d", w.resp));

  // Both use the new map. The two ports were in flight together, so the read may come before
  // or after the write, and the trace shows which.
  written = merged_line(0, w);
  t_wr = first_column(new_sc, `SL_CMD_WR, new_fold);
  t_rd = first_column(new_sc, `SL_CMD_RD, new_fold);
  $display("[tb] WR of the line at %0d, RD at %0d", t_wr, t_rd);
  check(t_wr >= 0, "no WR to the line's location under the new map");
  if (old_sc != new_sc || old_fold != new_fold) begin
    longint old_wr = first_column(old_sc, `SL_CMD_WR, old_fold);
    longint old_rd = first_column(old_sc, `SL_CMD_RD, old_fold);
    check(old_wr < 0 && old_rd < 0, "column command to the line's location under the old map");
  end
  if (t_rd >= 0 && t_rd < t_wr) check_line_read(r, 0, 0, "read before the waiting write");
  else check_line_read(r, written, 0, "read after the waiting write");

  // After the B every port sees the write
  r2 = read_burst(3, where, 1);
  wait_done(r2);
  check_line_read(r2, written, 0, "read after the B");

  // Traffic under the new map, two ports over the whole range so that both subchannels see it
  columns[0] = u_ddr0.command_count[`SL_CMD_RD] + u_ddr0.command_count[`SL_CMD_WR];
  columns[1] = u_ddr1.command_count[`SL_CMD_RD] + u_ddr1.command_count[`SL_CMD_WR];
  fork
    random_traffic(0, 120, 50, 40'h0, 40'h4_0000);
    random_traffic(2, 120, 50, 40'h0, 40'h10_0000_0000);
    random_traffic(3, 120, 40, 40'h12_0000, 40'h1_0000);
    random_traffic(5, 120, 60, 40'h0, 40'h10_0000_0000);
  join
  wait_idle();
  columns[0] = u_ddr0.command_count[`SL_CMD_RD] + u_ddr0.command_count[`SL_CMD_WR] - columns[0];
  columns[1] = u_ddr1.command_count[`SL_CMD_RD] + u_ddr1.command_count[`SL_CMD_WR] - columns[1];
  $display("[tb] column commands under the new map: %0d on subchannel 0, %0d on subchannel 1",
           columns[0], columns[1]);
  check(columns[0] > 0 && columns[1] > 0, "traffic under the new map missed a subchannel");
  read_back(0, 40'h0, 512);
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// RAA_IMT raised while an RFMsb waits

// Streaming reads to one bank of X's set, alternating between two rows so that each waits in
// the queue for its ACT. Row hits at the full rate of four ports would take every column slot
// from the best-effort reads to X.
task automatic legal_set_stream(int port, int bg, int ba, int row);
  int column = 16 * port;
  int n = 0;
  while (maint_traffic) begin
    sl_tb_burst b;
    while (maint_traffic && port_outstanding(port) >= 3) @(posedge clk);
    if (!maint_traffic) break;
    b = new(port, 0, address_at(0, 0, bg, ba, row + 64 * (n % 2), column), 1, 5, 1, port);
    n++;
    b.streaming = 1;
    submit(b);
    column = (column + 1) % 128;
    @(posedge clk);
  end
endtask

// RFMsb of subchannel 0, rank 0 and one bank address from a cycle on
function automatic int rfm_from(int ba, longint after);
  int n = 0;
  foreach (u_ddr0.maint_log[i])
  if (u_ddr0.maint_log[i].cmd == `SL_CMD_RFM && u_ddr0.maint_log[i].rank == 0 &&
      u_ddr0.maint_log[i].ba == ba && u_ddr0.maint_log[i].t >= after)
    n++;
  return n;
endfunction

task automatic test_legal_raa_raise();
  int ba = 1;
  int x = bank_index(0, 0, ba);
  int rows[2] = '{300, 420};
  int count;
  longint start, access;
  bit [31:0] raised = 32'h81;

  rh_cfg0 = 32'h81;
  rh_cfg1 = 0;
  apply_reset();
  boot();
  start = cycle;

  // Streams to bank address 1 of bank groups 1 to 7 hold the RFMsb of X's set
  maint_traffic = 1;
  fork
    legal_set_stream(0, 1, ba, 500);
    legal_set_stream(1, 3, ba, 500);
    legal_set_stream(2, 5, ba, 500);
    legal_set_stream(3, 7, ba, 500);
  join_none
  repeat (100) @(posedge clk);

  // Ten row misses on X bring its count past RAA_IMT 8
  for (int i = 0; i < 10; i++) begin
    sl_tb_burst b = read_burst(4, address_at(0, 0, 0, ba, rows[i%2], i), 1);
    wait_done(b);
  end
  count = u_ddr0.raa_count[x];
  $display("[tb] X's activation count %0d, %0d RFMsb of its set since the streams started", count,
           rfm_from(ba, start));
  check(count >= 8, $sformatf("X's activation count %0d, below RAA_IMT 8", count));
  check(rfm_from(ba, start) == 0, "the RFMsb of X's set did not wait for the streams");

  raised[`SL_RH_CFG0_RAA_IMT] = 200;
  csr_write(`SL_CSR_RH_CFG0, raised);
  access = u_apb.last_access_cycle;

  // Ten more ACTs, then the streams stop. With RAA_IMT 200 the set needs no RFMsb.
  for (int i = 0; i < 10; i++) begin
    sl_tb_burst b = read_burst(4, address_at(0, 0, 0, ba, rows[i%2], 20 + i), 1);
    wait_done(b);
  end
  stop_traffic();
  disable fork;
  repeat (500) @(posedge clk);
  $display(
      "[tb] RH_CFG0 written in cycle %0d, X's activation count now %0d, %0d RFMsb of its set after the write",
      access, u_ddr0.raa_count[x], rfm_from(ba, access + 1));
  // The register holds the new value from the cycle after the access cycle w and the RFM
  // request three cycles later, so the old request can last to cycle w + 3. A pick on it reaches
  // the DFI two cycles after the pick, in w + 5 at the latest.
  check(rfm_from(ba, access + 6) == 0, $sformatf(
        "RFMsb of X's set after RAA_IMT rose to 200 in cycle %0d", access));
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// STREAM_CAP lowered and raised under random traffic

// Streaming reads in flight in a cycle: accepted by then, first R beat later
function automatic int streams_in_flight_at(longint t);
  int n = 0;
  foreach (legal_stream_reads[i]) begin
    sl_tb_burst b = legal_stream_reads[i];
    if (b.t_accept >= 0 && b.t_accept <= t && (b.t_first_valid < 0 || b.t_first_valid > t)) n++;
  end
  return n;
endfunction

// Worst AR-to-first-R latency of the streaming reads accepted in cycles from to to
function automatic void stream_phase(longint from, longint to, output int count,
                                     output sl_tb_burst worst);
  count = 0;
  worst = null;
  foreach (legal_stream_reads[i]) begin
    sl_tb_burst b = legal_stream_reads[i];
    if (b.t_accept < from || b.t_accept > to) continue;
    count++;
    if (worst == null || b.latency > worst.latency) worst = b;
  end
endfunction

// Where a streaming read's cycles went: its first line's RD on the DFI, and the last beat of the
// port's previous read burst, in front of it in R order
function automatic void stream_read_trace(sl_tb_burst b);
  int sc = model.map.subchannel(b.addr[39:6]);
  bit [30:0] fold = fold_of(b.addr);
  longint rd = -1;
  longint previous_done = -1;
  int size = sc ? u_ddr1.trace.size() : u_ddr0.trace.size();
  for (int i = 0; i < size && rd < 0; i++) begin
    int t = sc ? u_ddr1.trace[i].t : u_ddr0.trace[i].t;
    int cmd = sc ? u_ddr1.trace[i].cmd : u_ddr0.trace[i].cmd;
    bit [30:0] line = sc ? u_ddr1.trace[i].fold : u_ddr0.trace[i].fold;
    if (cmd == `SL_CMD_RD && line == fold && t > b.t_accept) rd = t;
  end
  foreach (legal_stream_reads[i])
  if (legal_stream_reads[i].port == b.port && legal_stream_reads[i].t_accept < b.t_accept &&
      legal_stream_reads[i].t_done > previous_done)
    previous_done = legal_stream_reads[i].t_done;
  $display(
      "[tb]   %s: AR %0d, first line's RD on subchannel %0d at AR + %0d, previous burst of the port done at AR + %0d, first R at AR + %0d",
      b.describe(), b.t_accept, sc, rd - b.t_accept, previous_done - b.t_accept, b.latency);
endfunction

task automatic set_stream_cap(int cap, output longint access);
  bit [31:0] value = `SL_SCHED_CFG1_RESET;
  value[`SL_SCHED_STREAM_CAP] = cap;
  csr_write(`SL_CSR_SCHED_CFG1, value);
  access = u_apb.last_access_cycle;
endtask

task automatic test_legal_stream_cap_lower();
  int cycles = 8000;
  int high_cap = 200;
  longint start, stop, lowered, raised;
  int in_flight[2];
  int counts[3];
  sl_tb_burst worst[3];
  string names[3] = '{
      "STREAM_CAP 200 before the write of 0",
      "STREAM_CAP 0",
      "STREAM_CAP 200 again"
  };
  void'($value$plusargs("CYCLES=%d", cycles));
  apply_reset();
  boot();
  set_stream_cap(high_cap, start);
  legal_writes.delete();
  legal_stream_reads.delete();
  start = cycle;
  stop = start + cycles;
  u_ddr0.trace_on = 1;
  u_ddr1.trace_on = 1;

  // The cap falls to 0 after 30% of the run and rises again after 65%
  fork
    legal_random_source(0, stop);
    legal_random_source(1, stop);
    legal_random_source(2, stop);
    legal_random_source(3, stop);
    legal_random_source(4, stop);
    legal_random_source(5, stop);
    begin
      while (cycle < start + cycles * 3 / 10) @(posedge clk);
      set_stream_cap(0, lowered);
      while (cycle < start + cycles * 65 / 100) @(posedge clk);
      set_stream_cap(high_cap, raised);
    end
  join
  wait_idle();

  // Every written burst reads back
  foreach (legal_writes[i]) begin
    while (port_outstanding(5) >= 8) @(posedge clk);
    void'(read_burst(5, legal_writes[i].addr, legal_writes[i].len));
  end
  wait_idle();

  // Reads in flight when the cap changed have their data checked like every other read
  // by the model. Latency is printed by the cap in force at the AR and not held to the table,
  // because this load is above that of the requirements.
  in_flight[0] = streams_in_flight_at(lowered);
  in_flight[1] = streams_in_flight_at(raised);
  $display(
      "[tb] STREAM_CAP 0 written in cycle %0d with %0d streaming reads in flight, 200 in cycle %0d with %0d in flight",
      lowered, in_flight[0], raised, in_flight[1]);
  stream_phase(start, lowered, counts[0], worst[0]);
  stream_phase(lowered + 1, raised, counts[1], worst[1]);
  stream_phase(raised + 1, stop, counts[2], worst[2]);
  for (int i = 0; i < 3; i++) begin
    check(counts[i] > 0, $sformatf("no streaming read accepted with %s", names[i]));
    if (counts[i] == 0) continue;
    $display("[tb] %s: %0d streaming reads, worst AR-to-first-R latency %0d cycles", names[i],
             counts[i], worst[i].latency);
    stream_read_trace(worst[i]);
  end
  $display("[tb] latency table at STREAM_CAP 0 (acts as 1): %0d cycles",
           stream_table_sum() - (`SL_SCHED_CFG1_RESET & 32'hFFF) + 1);
  check(in_flight[0] > 0, "no streaming read in flight when STREAM_CAP fell to 0");
  check(in_flight[1] > 0, "no streaming read in flight when STREAM_CAP rose to 200");
  check(legal_writes.size() > 0, "no write in the run");
  $display("[tb] %0d writes read back", legal_writes.size());
  report_maintenance();
  check_port_counters();
endtask

task automatic run_legal_test(string name, output bit found);
  found = 1;
  case (name)
    "legal_init_codes":
    fork
      test_legal_init_codes();
    join
    "legal_reset_axi":
    fork
      test_legal_reset_axi();
    join
    "legal_reset_apb":
    fork
      test_legal_reset_apb();
    join
    "legal_urgent_timing":
    fork
      test_legal_urgent_timing();
    join
    "legal_map_disabled":
    fork
      test_legal_map_disabled();
    join
    "legal_raa_raise":
    fork
      test_legal_raa_raise();
    join
    "legal_stream_cap_lower":
    fork
      test_legal_stream_cap_lower();
    join
    default: found = 0;
  endcase
endtask
