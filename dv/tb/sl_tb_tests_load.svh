// Load tests: streaming latency, data-bus utilization and bandwidth shares

// Streaming ports at a fixed rate, host and write-back ports saturating
// The four streaming ports share one sequential stream, burst by burst. The engines stream only
// inside a frame, so a source holds its bursts from each frame_sync pulse until the refresh
// window that the pulse opens has closed (the inter-frame gap).
function automatic bit in_frame_gap();
  if (frame_period <= 0) return 0;
  return cycle % frame_period < ref_window[`SL_REF_WINDOW_LEN] + 8;
endfunction

sl_tb_burst stream_bursts[$];

// ACTs to an aggressor row with its victim refresh pending
// Only an urgent streaming read may make one. Its AR was accepted at least 6 + STREAM_CAP cycles
// earlier (AR to queue entry on the unloaded path, then the age cap), and it is still outstanding.
function automatic bit urgent_stream_read_to(int sc, int bank, int row, longint t, int cap);
  foreach (model.reads_outstanding[i]) begin
    sl_tb_burst b = model.reads_outstanding[i];
    bit [33:0] first_line;
    bit [33:0] last_line;
    if (!b.streaming || b.t_accept < 0 || t - b.t_accept < 6 + cap) continue;
    first_line = b.addr[39:6];
    last_line  = (b.addr + (b.len + 1) * (1 << b.size) - 1) >> 6;
    for (bit [33:0] line = first_line; line <= last_line; line++) begin
      int line_sc, rank, bg, ba, line_row, col;
      model.map.decode(line, line_sc, rank, bg, ba, line_row, col);
      if (line_sc == sc && rank * 32 + bg * 4 + ba == bank && line_row == row) return 1;
    end
  end
  return 0;
endfunction

int aggressor_acts_passed = 0;

function automatic void judge_aggressor_acts(int sc);
  int size = sc ? u_ddr1.aggressor_acts.size() : u_ddr0.aggressor_acts.size();
  for (int i = 0; i < size; i++) begin
    longint t = sc ? u_ddr1.aggressor_acts[i].t : u_ddr0.aggressor_acts[i].t;
    int bank = sc ? u_ddr1.aggressor_acts[i].bank : u_ddr0.aggressor_acts[i].bank;
    int row = sc ? u_ddr1.aggressor_acts[i].row : u_ddr0.aggressor_acts[i].row;
    int cap = sc ? u_ddr1.stream_cap : u_ddr0.stream_cap;
    string text = $sformatf(
        "ACT in cycle %0d to aggressor row 0x%0h of bank %0d before its victim refresh is done, with no urgent streaming read to it",
        t,
        row,
        bank
    );
    if (urgent_stream_read_to(sc, bank, row, t, cap)) begin
      aggressor_acts_passed++;
      continue;
    end
    if (sc) u_ddr1.fail(text);
    else u_ddr0.fail(text);
  end
  if (sc) u_ddr1.aggressor_acts.delete();
  else u_ddr0.aggressor_acts.delete();
endfunction

initial begin
  forever begin
    @(posedge clk);
    if (u_ddr0.aggressor_acts.size() > 0) judge_aggressor_acts(0);
    if (u_ddr1.aggressor_acts.size() > 0) judge_aggressor_acts(1);
  end
end


task automatic stream_source(int port, bit [39:0] base, int period, int bursts);
  for (int i = 0; i < bursts; i++) begin
    sl_tb_burst b = new(port, 0, base + 256 * (4 * i + port), 7, 5, 1, port);
    b.streaming = 1;
    while (in_frame_gap()) @(posedge clk);
    submit(b);
    stream_bursts.push_back(b);
    repeat (period) @(posedge clk);
  end
endtask

task automatic row_miss_source(int port, int bursts, int write_pct, int miss_pct,
                               int max_outstanding = 12);
  int sc = 0, rank = 0, bg = 0, ba = 0, row = 100, col = 0;
  for (int i = 0; i < bursts; i++) begin
    while (port_outstanding(port) >= max_outstanding) @(posedge clk);
    if ($urandom_range(99, 0) < miss_pct) begin
      sc   = $urandom_range(1, 0);
      rank = $urandom_range(1, 0);
      bg   = $urandom_range(7, 0);
      ba   = $urandom_range(3, 0);
      row  = $urandom_range(4000, 200);
      col  = $urandom_range(127, 0);
    end else col = (col + 1) % 128;
    if ($urandom_range(99, 0) < write_pct)
      void'(write_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
    else void'(read_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
  end
endtask

// Random single-line bursts of one direction at miss_pct row misses, offered as fast as the port
// takes them. Two bursts always wait on the address channel, whatever is outstanding, so the
// port's own limits and the queue limits are the only brake.
task automatic row_miss_stream(int port, bit write, int miss_pct);
  int sc = 0, rank = 0, bg = 0, ba = 0, row = 100, col = 0;
  forever begin
    while (port_waiting(port, write) >= 2) @(posedge clk);
    if ($urandom_range(99, 0) < miss_pct) begin
      sc   = $urandom_range(1, 0);
      rank = $urandom_range(1, 0);
      bg   = $urandom_range(7, 0);
      ba   = $urandom_range(3, 0);
      row  = $urandom_range(4000, 200);
      col  = $urandom_range(127, 0);
    end else col = (col + 1) % 128;
    if (write) void'(write_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
    else void'(read_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
  end
endtask

// Cycles with AR valid, AW valid and either of them, and address handshakes, per port
longint address_valid_cycles[6][3];
longint address_handshakes[6][2];
longint address_measured_cycles;

function automatic bit port_address_ready(int port, bit write);
  case (port)
    0: return write ? s_axi0_awready : s_axi0_arready;
    1: return write ? s_axi1_awready : s_axi1_arready;
    2: return write ? s_axi2_awready : s_axi2_arready;
    3: return write ? s_axi3_awready : s_axi3_arready;
    4: return write ? s_axi4_awready : s_axi4_arready;
    default: return write ? s_axi5_awready : s_axi5_arready;
  endcase
endfunction

task automatic count_address_valid();
  address_measured_cycles = 0;
  for (int p = 0; p < 6; p++) begin
    for (int k = 0; k < 3; k++) address_valid_cycles[p][k] = 0;
    for (int k = 0; k < 2; k++) address_handshakes[p][k] = 0;
  end
  forever begin
    @(posedge clk);
    address_measured_cycles++;
    for (int p = 0; p < 6; p++) begin
      bit read_valid = port_address_valid(p, 0);
      bit write_valid = port_address_valid(p, 1);
      if (read_valid) address_valid_cycles[p][0]++;
      if (write_valid) address_valid_cycles[p][1]++;
      if (read_valid || write_valid) address_valid_cycles[p][2]++;
      if (read_valid && port_address_ready(p, 0)) address_handshakes[p][0]++;
      if (write_valid && port_address_ready(p, 1)) address_handshakes[p][1]++;
    end
  end
endtask

// A saturating port has an address waiting in at least 90% of the measured cycles
function automatic void check_saturation(int port);
  real cycles = real'(address_measured_cycles);
  real read_fraction = real'(address_valid_cycles[port][0]) / cycles;
  real write_fraction = real'(address_valid_cycles[port][1]) / cycles;
  real either_fraction = real'(address_valid_cycles[port][2]) / cycles;
  $display(
      "[tb] port %0d: AR valid %0.1f%%, AW valid %0.1f%%, AR or AW valid %0.1f%% of %0d cycles, %0d reads and %0d writes accepted",
      port, 100.0 * read_fraction, 100.0 * write_fraction, 100.0 * either_fraction,
      address_measured_cycles, address_handshakes[port][0], address_handshakes[port][1]);
  check(address_measured_cycles > 0 && either_fraction >= 0.90, $sformatf(
        "port %0d had an address waiting in only %0.1f%% of the cycles, so it did not saturate",
        port,
        100.0 * either_fraction
        ));
endfunction

// Forced refreshes served, counted by the refresh units' bound checkers. A build without the
// checkers (SL_TB_NO_CHECKERS) counts none, so a test that needs them fails there.
function automatic int forced_refreshes(bit all_bank);
`ifdef SL_TB_NO_CHECKERS
  return 0;
`else
  if (all_bank)
    return dut.g_sc[0].u_ref.u_sl_ref_chk.forced_refab_count +
        dut.g_sc[1].u_ref.u_sl_ref_chk.forced_refab_count;
  return dut.g_sc[0].u_ref.u_sl_ref_chk.forced_refsb_count +
      dut.g_sc[1].u_ref.u_sl_ref_chk.forced_refsb_count;
`endif
endfunction

// Streaming bursts over 192 cycles, with the worst few and where they were accepted
function automatic void report_stream_misses();
  sl_tb_burst late[$];
  foreach (stream_bursts[i]) if (stream_bursts[i].latency > 192) late.push_back(stream_bursts[i]);
  late.rsort(b) with (b.latency);
  $display("[tb] %0d of %0d streaming bursts over 192 cycles", late.size(), stream_bursts.size());
  for (int i = 0; i < late.size() && i < 8; i++)
  $display(
      "[tb]   %0d cycles: %s accepted in cycle %0d",
      late[i].latency,
      late[i].describe(),
      late[i].t_accept
  );
endfunction

// Refresh with a low debit cap, and a tracker threshold low enough for the load to reach it
function automatic void program_stream_maintenance();
  int raa_imt = 32;
  int raa_mmt = 96;
  int mg_thresh = 16;
  int refw_mult = 4;
  int debit_cap = 2;
  void'($value$plusargs("RAA_IMT=%d", raa_imt));
  void'($value$plusargs("RAA_MMT=%d", raa_mmt));
  void'($value$plusargs("MG_THRESH=%d", mg_thresh));
  void'($value$plusargs("REFW_MULT=%d", refw_mult));
  void'($value$plusargs("DEBIT_CAP=%d", debit_cap));
  tim_value[6] = `SL_TIM6_RESET;
  ref_cfg = `SL_REF_CFG_RESET;
  ref_cfg[`SL_REF_CFG_DEBIT_CAP] = debit_cap;
  ref_window = `SL_REF_WINDOW_RESET;
  rh_cfg0 = `SL_RH_CFG0_RESET;
  rh_cfg0[`SL_RH_CFG0_RAA_IMT] = raa_imt;
  rh_cfg0[`SL_RH_CFG0_RAA_MMT] = raa_mmt;
  rh_cfg1 = 0;
  rh_cfg1[`SL_RH_CFG1_MG_THRESH] = mg_thresh;
  rh_cfg1[`SL_RH_CFG1_REFW_MULT] = refw_mult;
  frame_period = 20000;
endfunction

// DEBIT_CAP alternates by frame between its programmed value and 1. At the cap of 2 the REFsb
// rounds are postponable and the stream rarely holds them long enough to force one, while at 1
// every round is forced at its timer tick. The cap is lowered only once the window has closed,
// when the pulled-in REFab have taken the debit to the floor, so that the device model's refresh
// bound, which follows the cap at once, never drops below the refreshes already done.
task automatic alternate_debit_cap();
  bit [31:0] value = ref_cfg;
  int frame = 0;
  forever begin
    while (cycle % frame_period != ref_window[`SL_REF_WINDOW_LEN] + 100) @(posedge clk);
    value[`SL_REF_CFG_DEBIT_CAP] = frame % 2 ? 1 : ref_cfg[`SL_REF_CFG_DEBIT_CAP];
    csr_write(`SL_CSR_REF_CFG, value);
    frame++;
    @(posedge clk);
  end
endtask

task automatic test_stream_latency();
  int cycles = 60000;
  int period = 27;
  int counts[5];
  int forced_before[2];
  string names[5] = '{"REFab", "REFsb", "RFMsb", "victim refreshes", "forced refreshes"};
  void'($value$plusargs("CYCLES=%d", cycles));
  program_stream_maintenance();
  apply_reset();
  boot();
  for (int k = 0; k < 2; k++) forced_before[k] = forced_refreshes(k);
  aggressor_acts_passed = 0;
  fork
    begin
      fork
        stream_source(0, 40'h100_0000, period, cycles / period);
        stream_source(1, 40'h100_0000, period, cycles / period);
        stream_source(2, 40'h100_0000, period, cycles / period);
        stream_source(3, 40'h100_0000, period, cycles / period);
      join
    end
    row_miss_stream(4, 1, 50);
    row_miss_stream(4, 0, 50);
    row_miss_stream(5, 1, 50);
    row_miss_stream(5, 0, 50);
    count_address_valid();
    alternate_debit_cap();
  join_any
  disable fork;
  check_saturation(4);
  check_saturation(5);
  wait_idle();
  $display("[tb] streaming requests %0d, worst AR-to-first-R latency %0d cycles (target 192)",
           model.streaming_count, model.streaming_worst);
  check(model.streaming_count > 0, "no streaming request measured");
  check(model.streaming_worst <= 192, $sformatf(
        "streaming latency %0d cycles exceeds 192", model.streaming_worst));
  report_stream_misses();

  // Maintenance that stood in the way of the stream
  counts[0] = u_ddr0.ref_ab_count + u_ddr1.ref_ab_count;
  counts[1] = u_ddr0.ref_sb_count + u_ddr1.ref_sb_count;
  counts[2] = u_ddr0.rfm_sb_count + u_ddr1.rfm_sb_count;
  counts[3] = u_ddr0.victim_refreshes.sum() + u_ddr1.victim_refreshes.sum();
  counts[4] = forced_refreshes(1) - forced_before[1] + forced_refreshes(0) - forced_before[0];
  for (int i = 0; i < 5; i++) begin
    $display("[tb] %0d %s during the run", counts[i], names[i]);
    check(counts[i] > 0, $sformatf("no %s during the streaming run", names[i]));
  end
  $display("[tb] forced refreshes: %0d REFab, %0d REFsb", forced_refreshes(1) - forced_before[1],
           forced_refreshes(0) - forced_before[0]);
  $display(
      "[tb] %0d ACTs of urgent streaming reads to aggressor rows with a victim refresh pending",
      aggressor_acts_passed);
  report_maintenance();
  check_bank_counters();
  check_port_counters();
endtask

// Worst case of the latency table on one bank

// Worst case of the streaming latency table at the programmed timing values. A term that stands
// for commands that the trial can see on the DFI names the event that must be there, between
// the read's AR and its RD, for the trial to have built the case.
typedef enum {
  STREAM_NEEDS_NONE,
  STREAM_NEEDS_WRITE,
  STREAM_NEEDS_ROW_WRITE,
  STREAM_NEEDS_VICTIM_ROW,
  STREAM_NEEDS_SET_CLOSE,
  STREAM_NEEDS_FORCED_REF,
  STREAM_NEEDS_ACT_WINDOW,
  STREAM_NEEDS_COLUMN
} stream_needs_e;

typedef struct {
  string name;
  int cycles;
  stream_needs_e needs;
} stream_term_t;

function automatic void stream_table(output stream_term_t terms[$]);
  int rcd = tim_value[0][7:0];
  int rp = tim_value[0][15:8];
  int rc = tim_value[0][31:24];
  int rrd_s = tim_value[1][7:0];
  int wr = tim_value[3][7:0];
  int faw = tim_value[3][15:8];
  int rtr = tim_value[3][31:24];
  int rfcsb = tim_value[4][23:16];
  int rfmsb = tim_value[4][31:24];
  int stream_cap = `SL_SCHED_CFG1_RESET & 32'hFFF;
  terms = '{
      '{"AR to queue entry", 6, STREAM_NEEDS_NONE},
      '{"wait for the port's own slot", 7, STREAM_NEEDS_NONE},
      '{"line of the port's previous burst", 5, STREAM_NEEDS_NONE},
      '{"wait for a read-queue entry", 0, STREAM_NEEDS_NONE},
      '{"wait in the queue until urgent", stream_cap + 1, STREAM_NEEDS_NONE},
      '{"WR or merge read to X before the urgency", 1, STREAM_NEEDS_WRITE},
      '{"write recovery and precharge of X", wr + rp, STREAM_NEEDS_ROW_WRITE},
      '{"victim row on X", rc, STREAM_NEEDS_VICTIM_ROW},
      '{"forced REFsb closing the rest of its set", 2 * 7 + 2, STREAM_NEEDS_SET_CLOSE},
      '{"one forced REFsb or RFMsb", rfcsb > rfmsb ? rfcsb : rfmsb, STREAM_NEEDS_FORCED_REF},
      '{"hand-over of the maintenance commands", 2, STREAM_NEEDS_NONE},
      '{"ACT window", faw - 3 * rrd_s, STREAM_NEEDS_ACT_WINDOW},
      '{"ACT to RD of the read", rcd, STREAM_NEEDS_NONE},
      '{"column slot", 3 * rtr - 1 + 2, STREAM_NEEDS_COLUMN},
      '{"RD to first R beat", 20, STREAM_NEEDS_NONE}
  };
endfunction

function automatic int stream_table_sum();
  stream_term_t terms[$];
  int sum = 0;
  stream_table(terms);
  foreach (terms[i]) sum += terms[i].cycles;
  return sum;
endfunction

// Count of the model's frequent-row entry holding a row of a bank of subchannel 0
function automatic int tracker_count(int b, int row);
  for (int i = 0; i < 16; i++)
  if (u_ddr0.mg_count[b][i] != 0 && u_ddr0.mg_row[b][i] == row) return u_ddr0.mg_count[b][i];
  return 0;
endfunction

// Reads from one port (5 unless given) that alternate the aggressor with three other rows of the
// bank, until the aggressor's count is one ACT short of MG_THRESH, then one read to the least
// counted of the three so that the aggressor's row is closed. That ACT can find the table full and lower every
// count, in which case the aggressor is topped up again.
task automatic hammer_to_threshold(int rank, int bg, int ba, int aggressor, int threshold,
                                   int port = 5);
  int b = bank_index(rank, bg, ba);
  int step = 0;
  int rounds = 0;
  do begin
    int closer = aggressor + 40;
    while (tracker_count(
        b, aggressor
    ) < threshold - 1 && step < 400) begin
      int row = step % 2 ? aggressor + 40 + 8 * ((step / 2) % 3) : aggressor;
      sl_tb_burst r = read_burst(port, address_at(0, rank, bg, ba, row, step % 128), 1);
      wait_done(r);
      step++;
    end
    for (int k = 1; k < 3; k++)
    if (tracker_count(b, aggressor + 40 + 8 * k) < tracker_count(b, closer))
      closer = aggressor + 40 + 8 * k;
    wait_done(read_burst(port, address_at(0, rank, bg, ba, closer, 0), 1));
    rounds++;
  end while (tracker_count(
      b, aggressor
  ) != threshold - 1 && rounds < 4);
  check(tracker_count(b, aggressor) == threshold - 1, $sformatf(
        "aggressor row %0d count %0d after %0d reads, expected %0d",
        aggressor,
        tracker_count(
            b, aggressor
        ),
        step,
        threshold - 1
        ));
endtask

// One trial, in cycles of the DFI. X has bank address 3, so the round that starts at the tick
// refreshes bank addresses 0 to 2 of both ranks as postponable REFsb and then offers X's, which
// waits because a streaming read to X is queued by then. Writing DEBIT_CAP 1 force_after cycles
// after R's AR forces that last REFsb alone, and the cap goes back to 2 once it has issued. Before
// the tick the seven other banks of X's set get a row opened. Then, with nothing else queued,
// writes start a drain at once: six to new rows of X, the third of them to the aggressor row,
// whose ACT brings it to MG_THRESH, and six to bank address 3 of the other rank. Two streaming
// reads to R's row and then R arrive while writes are left above WR_LOW, so they wait for their
// age cap. Once X's REFsb is seen, four reads to closed banks of the sets refreshed at the tick
// come act_lead cycles before tRFCsb ends, and a best-effort read on the other rank column_lead
// cycles before R's RD can be legal. The events between R's AR and its RD are taken from the
// device model's trace.
typedef struct {
  longint accept;
  longint urgent;
  int latency;
  longint rd;
  int writes;
  int row_writes;
  longint last_wr;
  int victim_acts;
  longint victim;
  longint next_victim;
  longint refsb;
  longint force_write;
  int forced;
  int set_closes;
  int rank_refs;
  int rfmsb;
  longint act;
  int window_acts;
  int column_wait;
  int other_rank_columns;
  int older_urgent;
  bit ref_offer;
} stream_trial_t;

function automatic bit stream_trial_shows(stream_trial_t result, stream_needs_e needs);
  int rfcsb = tim_value[4][23:16];
  case (needs)
    STREAM_NEEDS_WRITE: return result.writes > 0;
    STREAM_NEEDS_ROW_WRITE: return result.row_writes > 0;
    STREAM_NEEDS_VICTIM_ROW:
    return result.victim_acts == 1 && result.victim > result.last_wr &&
        result.next_victim > result.rd;
    STREAM_NEEDS_SET_CLOSE: return result.set_closes >= 7 && result.refsb > result.victim;
    STREAM_NEEDS_FORCED_REF:
    return result.refsb > result.victim && result.refsb > result.force_write && result.forced > 0;
    STREAM_NEEDS_ACT_WINDOW:
    return result.window_acts >= 4 && result.act > result.refsb + rfcsb && result.rank_refs == 0;
    STREAM_NEEDS_COLUMN:
    return result.other_rank_columns > 0 && result.column_wait > 0 && result.older_urgent >= 2 &&
        result.ref_offer;
    default: return 1;
  endcase
endfunction

// Set by the forked cap writer of a trial. They sit at module level because a
// join_none process of Verilator works on copies of the task's automatic variables.
bit worst_force_done;
longint worst_force_write;

task automatic stream_worst_trial(
    int rank, int bg, int ba, int aggressor, int other_row, int writes, longint at, int write_lead,
    int older_lead, int force_after, int act_lead, int column_lead, output stream_trial_t result);
  int bank = bg * 4 + ba;
  int rcd = tim_value[0][7:0];
  int faw = tim_value[3][15:8];
  int rfcsb = tim_value[4][23:16];
  int from;
  int maint_from;
  int forced_from;
  sl_tb_burst stream;
  sl_tb_burst opened[$];
  sl_tb_burst write_lines[$];
  sl_tb_burst window_reads[$];
  sl_tb_burst older[$];
  bit [30:0] fold;

  // Rows open on the rest of X's set
  wait_until(at - write_lead - 120);
  for (int g = 0; g < 8; g++)
    if (g != bg) opened.push_back(read_burst(5, address_at(0, rank, g, ba, other_row + g, 0), 1));
  foreach (opened[i]) wait_done(opened[i]);

  wait_until(at - write_lead);
  from = u_ddr0.trace.size();
  maint_from = u_ddr0.maint_log.size();
  forced_from = forced_refsb_sc0();
  for (int i = 0; i < writes / 2; i++)
    write_lines.push_back(
        write_burst(4, address_at(0, rank, bg, ba, i == 2 ? aggressor : other_row + 8 + i, 9), 1));
  for (int i = 0; i < writes / 2; i++)
    write_lines.push_back(write_burst(4, address_at(0, 1 - rank, i % 8, ba, other_row, i), 1));
  // Two streaming reads to R's row a few cycles ahead of R, so that they are urgent and older
  wait_until(at - older_lead);
  for (int p = 0; p < 2; p++) begin
    sl_tb_burst b = new(
        p, 0, address_at(0, rank, bg, ba, other_row + 8 + writes, 65 + p), 1, 5, 1, p
    );
    b.streaming = 1;
    submit(b);
    older.push_back(b);
  end
  wait_until(at);
  stream = new(2, 0, address_at(0, rank, bg, ba, other_row + 8 + writes, 64), 1, 5, 1, 0);
  stream.streaming = 1;
  submit(stream);
  worst_force_done  = 0;
  worst_force_write = 0;

  // The cap that forces X's REFsb, then step 4 and the column read, placed from that REFsb
  fork
    begin
      longint t_ref = -1;
      wait_accepted(stream);
      wait_until(stream.t_accept + force_after);
      worst_force_write = cycle;
      csr_write(`SL_CSR_REF_CFG, ref_cfg_value(1, 1, 0));
      for (int waited = 0; waited < 400 && t_ref < 0 && !stream.done; waited++) begin
        @(posedge clk);
        t_ref = refsb_at(maint_from, rank, ba, stream.t_accept);
      end
      csr_write(`SL_CSR_REF_CFG, ref_cfg_value(1, 2, 0));
      if (t_ref >= 0) begin
        wait_until(t_ref + rfcsb - act_lead);
        for (int g = 0; g < 4; g++)
        window_reads.push_back(
            read_burst(
            (g + 1) % 4, address_at(0, rank, g < 3 ? g : 4, g % 3, other_row + 16 + g, 1), 1));
        wait_until(t_ref + rfcsb + faw - 6 + rcd - column_lead);
        void'(read_burst(5, address_at(0, 1 - rank, 0, 1, other_row + 1, 1), 1));
      end
      worst_force_done = 1;
    end
  join_none
  wait_done(stream);
  wait (worst_force_done);
  result.force_write = worst_force_write;
  fold = fold_of(stream.addr);
  result.accept = stream.t_accept;
  result.urgent = urgent_from(stream);
  result.latency = stream.latency;
  result.rd = column_time(from, `SL_CMD_RD, fold, 0);
  result.act =
      row_command_at(from, `SL_CMD_ACT, rank, bank, other_row + 8 + writes, stream.t_accept);
  result.writes = 0;
  result.row_writes = 0;
  result.last_wr = -1;
  result.victim_acts = 0;
  result.victim = -1;
  result.rfmsb = 0;
  result.set_closes = 0;
  result.window_acts = 0;
  result.other_rank_columns = 0;
  result.older_urgent = 0;
  result.ref_offer = 0;
  foreach (older[i]) begin
    longint t = column_time(from, `SL_CMD_RD, fold_of(older[i].addr), 0);
    wait_done(older[i]);
    if (older[i].t_accept < stream.t_accept && t >= result.act + rcd - 1 && t < result.rd)
      result.older_urgent++;
  end
  result.forced = forced_refsb_sc0() - forced_from;
  result.refsb  = refsb_at(maint_from, rank, ba, stream.t_accept);
  if (result.refsb > result.rd) result.refsb = -1;
  result.column_wait = result.rd - (result.act + rcd);

  // Other REFsb of X's rank whose tRFCsb overlaps the one of X
  result.rank_refs   = 0;
  for (int i = maint_from; i < u_ddr0.maint_log.size(); i++)
    if (u_ddr0.maint_log[i].cmd == `SL_CMD_REF && u_ddr0.maint_log[i].rank == rank &&
      (u_ddr0.maint_log[i].ab || u_ddr0.maint_log[i].ba != ba) && result.refsb >= 0 &&
      u_ddr0.maint_log[i].t > result.refsb - rfcsb && u_ddr0.maint_log[i].t < result.act)
      result.rank_refs++;

  for (int i = from; i < u_ddr0.trace.size(); i++) begin
    int t = u_ddr0.trace[i].t;
    bit same_rank = u_ddr0.trace[i].cs[rank];
    if (t < stream.t_accept || result.rd < 0 || t >= result.rd) continue;
    case (u_ddr0.trace[i].cmd)
      `SL_CMD_WR:
      if (same_rank && u_ddr0.trace[i].bank == bank) begin
        result.writes++;
        result.last_wr = t;
      end else if (!same_rank && t >= result.act + rcd - 1) result.other_rank_columns++;
      `SL_CMD_RD: if (!same_rank && t >= result.act + rcd - 1) result.other_rank_columns++;
      `SL_CMD_ACT:
      if (same_rank && u_ddr0.trace[i].bank == bank) begin
        if (u_ddr0.trace[i].addr == aggressor - 1 || u_ddr0.trace[i].addr == aggressor + 1) begin
          result.victim_acts++;
          result.victim = t;
        end else if (u_ddr0.trace[i].addr == aggressor ||
                     u_ddr0.trace[i].addr >= other_row + 8 &&
                     u_ddr0.trace[i].addr < other_row + 8 + writes / 2)
          result.row_writes++;
      end else if (same_rank && t < result.act && t >= result.act - faw) result.window_acts++;
      `SL_CMD_PRE:
      if (same_rank && u_ddr0.trace[i].bank % 4 == ba && u_ddr0.trace[i].bank != bank &&
          result.victim >= 0 && t > result.victim && (result.refsb < 0 || t < result.refsb))
        result.set_closes++;
      `SL_CMD_RFM: if (same_rank && u_ddr0.trace[i].bank % 4 == ba) result.rfmsb++;
      `SL_CMD_REF:
      if (same_rank && t >= result.act + rcd - 2 && result.refsb >= 0 && t > result.refsb)
        result.ref_offer = 1;
      default: ;
    endcase
  end
  foreach (write_lines[i]) wait_done(write_lines[i]);
  wait_dram_idle();
  result.next_victim =
      row_command_at(from, `SL_CMD_ACT, rank, bank, aggressor + 1, stream.t_accept);
  if ($test$plusargs("TRIAL_TRACE_ALL"))
    print_trace(from, at - write_lead, result.rd + 20, result.urgent, rank, ba);
  if ($test$plusargs("TRIAL_TRACE")) begin
    foreach (window_reads[i])
    $display(
        "[tb]   window read %0d accepted at urgent+%0d", i, window_reads[i].t_accept - result.urgent
    );
    for (int i = maint_from; i < u_ddr0.maint_log.size(); i++)
    $display(
        "[tb]   %0d (urgent+%0d): maintenance cmd %0d rank %0d ab %0d ba %0d",
        u_ddr0.maint_log[i].t,
        u_ddr0.maint_log[i].t - result.urgent,
        u_ddr0.maint_log[i].cmd,
        u_ddr0.maint_log[i].rank,
        u_ddr0.maint_log[i].ab,
        u_ddr0.maint_log[i].ba
    );
    for (int i = from; i < u_ddr0.trace.size(); i++)
    if (u_ddr0.trace[i].t >= result.act - 24 && u_ddr0.trace[i].t <= result.rd + 20)
      $display(
          "[tb]   %0d (urgent+%0d): cmd %0d cs %0d bank %0d addr 0x%0h",
          u_ddr0.trace[i].t,
          u_ddr0.trace[i].t - result.urgent,
          u_ddr0.trace[i].cmd,
          u_ddr0.trace[i].cs,
          u_ddr0.trace[i].bank,
          u_ddr0.trace[i].addr
      );
  end
endtask

// DEBIT_CAP 2 with PULLIN 0 makes every tick start a postponable round, whose REFsb of bank
// address 0 shows the tick on the DFI in the idle round. MG_THRESH 16 lets a few dozen ACTs call a
// victim refresh, one trial every two intervals.
//
// The round's REFsb hold the drain's column commands, so its third row of X opens about 29
// cycles after the tick whatever the write lead, and its WR about six cycles later. The older
// reads arrive 16 cycles after the tick and R one to three cycles after them, which puts that WR
// at their urgency and starts the first victim row before it. X's REFsb is offered about 30
// cycles after the tick, when R is queued, and the cap is lowered 40 to 52 cycles after R's AR,
// after the victim row has started. The leads of the four ACTs and of the column read are stepped
// by trial.
task automatic test_stream_worst_bank();
  int refi = tim_value[6][15:0];
  int rank = 0;
  int bg = 3;
  int ba = 3;
  int aggressor = 1000;
  int threshold = 16;
  int trials = 24;
  int wr_high = `SL_SCHED_CFG0_RESET & 32'h3F;
  int worst = 0;
  int full_cases = 0;
  int worst_full = 0;
  int x_cases = 0;
  int worst_x = 0;
  int lead[2] = '{72, 74};
  int force_afters[4] = '{40, 44, 48, 52};
  int older_leads[3] = '{1, 2, 3};
  int act_leads[4] = '{16, 17, 18, 19};
  int column_leads[3] = '{20, 22, 24};
  int ar_after_tick = 16;
  int write_lead_force = 0;
  longint idle_ref[4];
  longint first_tick;
  stream_term_t terms[$];
  int term_seen[$];
  void'($value$plusargs("TRIALS=%d", trials));
  void'($value$plusargs("WRITE_LEAD=%d", write_lead_force));
  void'($value$plusargs("AR_AFTER_TICK=%d", ar_after_tick));
  stream_table(terms);
  foreach (terms[i]) term_seen.push_back(0);

  // RFMsb are kept out of the case by activation thresholds that the hammer never reaches
  rh_cfg0[`SL_RH_CFG0_RAA_IMT] = 500;
  rh_cfg0[`SL_RH_CFG0_RAA_MMT] = 1000;
  ref_cfg = ref_cfg_value(1, 2, 0);
  rh_cfg1 = rh_cfg1_value(threshold);
  apply_reset();
  boot();
  for (int a = 0; a < 4; a++) first_refresh(0, 0, a, idle_ref[a]);
  first_tick = idle_ref[0];
  for (int a = 1; a < 4; a++) if (idle_ref[a] < first_tick) first_tick = idle_ref[a];
  u_ddr0.trace_on = 1;
  $display("[tb] bank X: subchannel 0 rank %0d bank group %0d bank %0d, table sum %0d cycles",
           rank, bg, ba, stream_table_sum());

  for (int n = 0; n < trials; n++) begin
    longint tick = first_tick + refi * (2 * n + 3);
    int write_lead = write_lead_force > 0 ? write_lead_force : lead[n%2];
    int force_after = force_afters[(n/2)%4];
    int older_lead = older_leads[(n/2)%3];
    int act_lead = act_leads[(n/2)%4];
    int column_lead = column_leads[(n/2)%3];
    longint at = tick + ar_after_tick + older_lead;
    stream_trial_t result;
    bit built = 1;
    bit on_x = 1;
    wait_until(tick - 2 * refi + 400);
    hammer_to_threshold(rank, bg, ba, aggressor, threshold);
    check(cycle < at - write_lead - 120, $sformatf(
          "hammer reads of trial %0d still running at %0d", n, cycle));
    stream_worst_trial(rank, bg, ba, aggressor, 3000 + 32 * n, wr_high, at, write_lead, older_lead,
                       force_after, act_lead, column_lead, result);
    foreach (terms[i])
    if (stream_trial_shows(result, terms[i].needs)) term_seen[i]++;
    else begin
      built = 0;
      if (!(terms[i].needs inside {STREAM_NEEDS_ACT_WINDOW, STREAM_NEEDS_COLUMN})) on_x = 0;
    end
    $display(
        "[tb] trial %0d: writes %0d ahead, AR at tick+%0d, cap lowered at AR+%0d, latency %0d (table %0d); cycles from the earliest urgency: last WR to X %0d (%0d WR, %0d row openings), victim ACT %0d (%0d in front, next %0d), REFsb %0d after %0d PREs of its set (%0d forced, %0d other REFsb of the rank in its tRFCsb), %0d RFMsb, R's ACT %0d with %0d ACTs in the window, RD %0d, %0d after RCD with %0d other-rank column commands, %0d older urgent reads and %s REF offer%s",
        n, write_lead, result.accept - tick, result.force_write - result.accept, result.latency,
        stream_table_sum(), result.last_wr - result.urgent, result.writes, result.row_writes,
        result.victim - result.urgent, result.victim_acts, result.next_victim - result.urgent,
        result.refsb - result.urgent, result.set_closes, result.forced, result.rank_refs,
        result.rfmsb, result.act - result.urgent, result.window_acts, result.rd - result.urgent,
        result.column_wait, result.other_rank_columns, result.older_urgent,
        result.ref_offer ? "a" : "no", built ? ", built" : "");
    check(result.rd >= 0, $sformatf("no RD of the streaming read of trial %0d", n));
    check(result.latency >= 0 && result.latency <= 192, $sformatf(
          "trial %0d: streaming latency %0d cycles exceeds 192", n, result.latency));
    if (result.latency > worst) worst = result.latency;
    if (built) begin
      full_cases++;
      if (result.latency > worst_full) worst_full = result.latency;
    end
    if (on_x) begin
      x_cases++;
      if (result.latency > worst_x) worst_x = result.latency;
    end
    u_ddr0.trace.delete();
  end
  u_ddr0.trace_on = 0;
  wait_idle();
  foreach (terms[i])
    $display(
        "[tb] table term %-42s %3d cycles, %s",
        terms[i].name,
        terms[i].cycles,
        terms[i].needs == STREAM_NEEDS_NONE ? "not traced" : $sformatf(
            "seen in %0d of %0d trials", term_seen[i], trials
        )
    );
  $display(
      "[tb] worst streaming latency %0d cycles against the table's %0d (limit 192); %0d of %0d trials had every traced term of the table, worst of them %0d",
      worst, stream_table_sum(), full_cases, trials, worst_full);
  $display(
      "[tb] %0d of %0d trials had every traced term on X (the WR, the victim row, the REFsb closing its set), worst of them %0d",
      x_cases, trials, worst_x);
  check(full_cases > 0, "no trial built every traced term of the table's worst case");
  report_maintenance();
  check_port_counters();
endtask

// Data-bus utilization on the DFI over a window after warm-up
task automatic measure_utilization(int warmup, int window, output real utilization);
  int start_busy;
  repeat (warmup) @(posedge clk);
  start_busy = u_ddr0.busy_cycles + u_ddr1.busy_cycles;
  repeat (window) @(posedge clk);
  utilization = real'(u_ddr0.busy_cycles + u_ddr1.busy_cycles - start_busy) / (2.0 * window);
endtask

task automatic sequential_reader(int port, bit [39:0] base, int bursts);
  for (int i = 0; i < bursts; i++) begin
    while (port_outstanding(port) >= 8) @(posedge clk);
    void'(read_burst(port, base + 512 * (4 * i + port), 15));
  end
endtask

task automatic test_util_seq();
  real utilization;
  apply_reset();
  boot();
  fork
    sequential_reader(0, 40'h100_0000, 3000);
    sequential_reader(1, 40'h100_0000, 3000);
    sequential_reader(2, 40'h100_0000, 3000);
    sequential_reader(3, 40'h100_0000, 3000);
    begin
      measure_utilization(3000, 10000, utilization);
      $display("[tb] sequential streaming reads: data-bus utilization %0.1f%% (target 85%%)",
               utilization * 100.0);
      check(utilization >= 0.85, $sformatf(
            "sequential utilization %0.1f%% below 85%%", utilization * 100.0));
    end
  join_any
  disable fork;
  wait_idle();
endtask

task automatic test_util_mix();
  real utilization;
  apply_reset();
  boot();
  for (int p = 0; p < 6; p++)
  fork
    automatic int port = p;
    row_miss_source(port, 100000, 33, 100, 32);
  join_none
  measure_utilization(3000, 10000, utilization);
  $display("[tb] 2:1 random read/write mix: data-bus utilization %0.1f%% (target 55%%)",
           utilization * 100.0);
  check(utilization >= 0.55, $sformatf("mixed utilization %0.1f%% below 55%%", utilization * 100.0
        ));
  disable fork;
  wait_idle();
endtask

// Six saturated ports, delivered share per 20,000-cycle window
task automatic saturating_reader(int port, bit [39:0] base);
  forever begin
    while (port_outstanding(port) >= 16) @(posedge clk);
    void'(read_burst(port, base + 256 * $urandom_range(16383, 0), 7));
  end
endtask

// Single lines that all map to one subchannel, enough of them to fill the port's own limit
task automatic one_subchannel_reader(int port, int sc);
  forever begin
    int rank = $urandom_range(1, 0);
    int bg = $urandom_range(7, 0);
    int ba = $urandom_range(3, 0);
    int row = $urandom_range(4000, 200);
    int col = $urandom_range(127, 0);
    while (port_outstanding(port) >= 64) @(posedge clk);
    void'(read_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
  end
endtask

// Best-effort shares: every queue limit in proportion to the weight, the read limits of one
// queue summing to the best-effort read cap, guarantees below the limits. A non-zero rate_total
// also splits that many bucket tokens per cycle (1/256 line) in proportion to the weights. The
// read and write limits are shared out among the ports of reader_mask and writer_mask.
// A port's part of the entries, never below the guarantee of 2 that every port keeps here
function automatic int share_limit(int weight, int entries, int weight_sum);
  int limit = weight * entries / weight_sum;
  return limit < 2 ? 2 : limit;
endfunction

int bucket_rate[6];

task automatic write_share_shadows(int weight[6], int rate_total = 0, bit [5:0] reader_mask = '1,
                                   bit [5:0] writer_mask = '1);
  int read_cap = 48;
  int write_entries = 32;
  int weight_sum = 0;
  int reader_sum = 0;
  int writer_sum = 0;
  foreach (weight[p]) begin
    weight_sum += weight[p];
    if (reader_mask[p]) reader_sum += weight[p];
    if (writer_mask[p]) writer_sum += weight[p];
  end
  csr_write(`SL_CSR_QOS_CFG, {8'd0, 8'd1, 1'b0, 7'(read_cap), 1'b0, 7'd64});
  csr_write(`SL_CSR_QOS_CLASS, 32'h0);
  for (int i = 0; i < 8; i++) csr_write(`SL_CSR_QOS_SLOT0 + 4 * i, 32'h0);
  for (int p = 0; p < 6; p++) begin
    bit [31:0] value = 0;
    value[`SL_QOS_PORT_WEIGHT] = weight[p];
    value[`SL_QOS_PORT_RQ_LIMIT] = reader_mask[p] ? share_limit(weight[p], read_cap, reader_sum) :
        2;
    value[`SL_QOS_PORT_WQ_LIMIT] = writer_mask[p] ?
        share_limit(weight[p], write_entries, writer_sum) : 2;
    value[`SL_QOS_PORT_RQ_GUAR] = 2;
    value[`SL_QOS_PORT_WQ_GUAR] = 2;
    csr_write(`SL_CSR_QOS_PORT0 + 4 * p, value);
  end
  for (int p = 0; p < 6; p++) begin
    bit [31:0] value = 0;
    value[`SL_QOS_BUCKET_RATE] = rate_total > 0 ? weight[p] * rate_total / weight_sum : 256;
    value[`SL_QOS_BUCKET_BURST] = rate_total > 0 ? 2 : 16;
    bucket_rate[p] = value[`SL_QOS_BUCKET_RATE];
    csr_write(`SL_CSR_QOS_BUCKET0 + 4 * p, value);
  end
endtask

task automatic program_shares(int weight[6], int rate_total = 0, bit [5:0] reader_mask = '1,
                              bit [5:0] writer_mask = '1);
  write_share_shadows(weight, rate_total, reader_mask, writer_mask);
  csr_write(`SL_CSR_QOS_COMMIT, 32'h1);
  csr_poll(`SL_CSR_STATUS, 32'h1 << `SL_STATUS_QOS_PENDING, 32'h0);
endtask

task automatic test_share(bit one_subchannel);
  int weight[6] = '{8, 8, 4, 4, 4, 4};
  int cycles = 100000;
  void'($value$plusargs("CYCLES=%d", cycles));
  apply_reset();
  boot();

  // Port 0 on subchannel 0 alone puts 5/8 of the traffic there. A subchannel carries at most
  // half a line per cycle (RATE 128), so the bucket rates sum to 192, below 128 x 8/5.
  program_shares(weight, one_subchannel ? 192 : 0);
  for (int p = 0; p < 6; p++)
  fork
    automatic int port = p;
    if (one_subchannel && port == 0) one_subchannel_reader(port, 0);
    else saturating_reader(port, 40'h100_0000 * (port + 1));
  join_none
  repeat (4000) @(posedge clk);
  measure_shares(weight, weight, cycles);
  disable fork;
  wait_idle();
endtask

// Saturating full-line writes, and a mix of full-line reads and writes on one region
task automatic saturating_writer(int port, bit [39:0] base);
  forever begin
    while (port_outstanding(port) >= 16) @(posedge clk);
    void'(write_burst(port, base + 256 * $urandom_range(16383, 0), 7));
  end
endtask

task automatic saturating_mixer(int port, bit [39:0] base, int write_pct);
  forever begin
    bit [39:0] addr = base + 256 * $urandom_range(16383, 0);
    while (port_outstanding(port) >= 16) @(posedge clk);
    if ($urandom_range(99, 0) < write_pct) void'(write_burst(port, addr, 7));
    else void'(read_burst(port, addr, 7));
  end
endtask

function automatic longint delivered_bytes(int port);
  return model.rd_bytes[port] + model.wr_bytes[port];
endfunction

function automatic longint total_bytes();
  longint total = 0;
  for (int p = 0; p < 6; p++) total += delivered_bytes(p);
  return total;
endfunction

// Delivered share of every port over 20,000-cycle windows taken every 1,000 cycles. A window that
// ends before commit_start is held to weight_before, one that starts after commit_end to
// weight_after, and one that spans the commit is only reported.
longint share_commit_start = 64'h7FFF_FFFF_FFFF_FFFF;
longint share_commit_end = 64'h7FFF_FFFF_FFFF_FFFF;
real share_peak_rate[6];

task automatic check_sliding_shares(int weight_before[6], int weight_after[6], int span);
  int window = 20000;
  int step = 1000;
  int per_window = window / step;
  longint history[6][$];
  longint stamp[$];
  real low[2][6];
  real high[2][6];
  int checked[2];
  int spanning = 0;
  longint history_total_start;
  for (int k = 0; k < 2; k++) begin
    checked[k] = 0;
    for (int p = 0; p < 6; p++) begin
      low[k][p]  = 1.0;
      high[k][p] = 0.0;
    end
  end

  for (int p = 0; p < 6; p++) share_peak_rate[p] = 0.0;
  history_total_start = total_bytes();
  for (int n = 0; n <= span / step; n++) begin
    if (n > 0) repeat (step) @(posedge clk);
    stamp.push_back(cycle);
    for (int p = 0; p < 6; p++) history[p].push_back(delivered_bytes(p));
    if (n >= per_window) begin
      longint delta[6];
      longint total = 0;
      longint first = stamp[n-per_window];
      int set;
      int weight_sum = 0;
      if (cycle <= share_commit_start) set = 0;
      else if (first >= share_commit_end) set = 1;
      else begin
        spanning++;
        continue;
      end
      for (int p = 0; p < 6; p++) begin
        real rate;
        delta[p] = history[p][n] - history[p][n-per_window];
        total += delta[p];
        weight_sum += set ? weight_after[p] : weight_before[p];
        rate = real'(delta[p]) / 64.0 / real'(cycle - first);
        if (rate > share_peak_rate[p]) share_peak_rate[p] = rate;
      end
      checked[set]++;
      for (int p = 0; p < 6; p++) begin
        real share = real'(set ? weight_after[p] : weight_before[p]) / real'(weight_sum);
        real got = (total > 0) ? real'(delta[p]) / real'(total) : 0.0;
        if (got < low[set][p]) low[set][p] = got;
        if (got > high[set][p]) high[set][p] = got;
        check(got >= share * 0.95 && got <= share * 1.05, $sformatf(
              "window %0d to %0d port %0d delivered share %0.3f outside %0.3f +-5%%",
              first,
              cycle,
              p,
              got,
              share
              ));
      end
    end
  end

  for (int k = 0; k < 2; k++) begin
    int weight_sum = 0;
    if (checked[k] == 0) continue;
    foreach (weight_before[p]) weight_sum += k ? weight_after[p] : weight_before[p];
    for (int p = 0; p < 6; p++)
    $display(
        "[tb] %s port %0d: share %0.3f to %0.3f against %0.3f over %0d windows",
        k ? "after commit," : "",
        p,
        low[k][p],
        high[k][p],
        real'(k ? weight_after[p] : weight_before[p]) / real'(weight_sum),
        checked[k]
    );
  end
  $display(
      "[tb] %0d windows checked, %0d spanning the commit not checked, %0.3f lines per cycle delivered",
      checked[0] + checked[1], spanning,
      real'(total_bytes() - history_total_start) / 64.0 / real'(cycle - stamp[0]));
  check(checked[0] + checked[1] >= 81, "fewer than 81 windows checked");
endtask

// Every port saturated over the measured span: an address waiting in at least 90% of the cycles
task automatic check_all_saturated();
  for (int p = 0; p < 6; p++) check_saturation(p);
endtask

// A bucket that never limits: every port's RATE above the most lines per cycle it got in a window
function automatic void check_rates_above_delivered();
  for (int p = 0; p < 6; p++) begin
    $display("[tb] port %0d: at most %0.3f lines per cycle in a window, bucket RATE %0d (%0.3f)",
             p, share_peak_rate[p], bucket_rate[p], real'(bucket_rate[p]) / 256.0);
    check(share_peak_rate[p] > 0.0 && real'(bucket_rate[p]) / 256.0 > share_peak_rate[p], $sformatf(
          "port %0d bucket RATE %0d is not above the %0.3f lines per cycle it got",
          p,
          bucket_rate[p],
          share_peak_rate[p]
          ));
  end
endfunction

// Shares and saturation measured together over span cycles
task automatic measure_shares(int weight_before[6], int weight_after[6], int span);
  fork
    count_address_valid();
  join_none
  check_sliding_shares(weight_before, weight_after, span);
  check_all_saturated();
endtask

// Bucket tokens per cycle shared out by the weights, 0 for queue limits alone
function automatic int share_rate_total(int rate_default);
  int rate_total = rate_default;
  void'($value$plusargs("RATE_TOTAL=%d", rate_total));
  return rate_total;
endfunction

// Write drains start at a lower watermark, because the writers' queue limits keep fewer writes
// queued per subchannel than the reset WR_HIGH of 24, and only the write age cap would start them
task automatic program_mixed_watermarks();
  int high = 8;
  int low = 2;
  bit [31:0] value = `SL_SCHED_CFG0_RESET;
  void'($value$plusargs("WR_HIGH=%d", high));
  void'($value$plusargs("WR_LOW=%d", low));
  value[`SL_SCHED_WR_HIGH] = high;
  value[`SL_SCHED_WR_LOW]  = low;
  csr_write(`SL_CSR_SCHED_CFG0, value);
endtask

// Six saturated ports: four readers, a write-back port writing and a host port mixing
task automatic start_mixed_saturation(bit one_subchannel = 0);
  for (int p = 0; p < 6; p++)
  fork
    automatic int port = p;
    if (one_subchannel && port == 0) one_subchannel_reader(port, 0);
    else if (port == 4) saturating_writer(port, 40'h100_0000 * (port + 1));
    else if (port == 5) saturating_mixer(port, 40'h100_0000 * (port + 1), 50);
    else saturating_reader(port, 40'h100_0000 * (port + 1));
  join_none
endtask

task automatic test_share_mix();
  int weight[6] = '{8, 8, 4, 4, 4, 4};
  int cycles = 100000;
  void'($value$plusargs("CYCLES=%d", cycles));
  apply_reset();
  boot();
  program_shares(weight, share_rate_total(96), 6'b101111, 6'b110000);
  program_mixed_watermarks();
  start_mixed_saturation();
  repeat (4000) @(posedge clk);
  measure_shares(weight, weight, cycles);
  disable fork;
  wait_idle();
  check_port_counters();
endtask

// The same mixed load with every bucket at RATE 256, which never limits, so that only the weights
// and the queue limits set the shares. With one_subchannel, reader port 0 sends all of its lines
// to subchannel 0.
task automatic test_share_mix_weights(bit one_subchannel);
  int weight[6] = '{8, 8, 4, 4, 4, 4};
  int cycles = 100000;
  void'($value$plusargs("CYCLES=%d", cycles));
  apply_reset();
  boot();
  program_shares(weight, 0, 6'b101111, 6'b110000);
  program_mixed_watermarks();
  start_mixed_saturation(one_subchannel);
  repeat (4000) @(posedge clk);
  measure_shares(weight, weight, cycles);
  check_rates_above_delivered();
  disable fork;
  wait_idle();
  check_port_counters();
endtask

// New shares written to the shadows and committed in the middle of saturated traffic
task automatic commit_shares_at(int weight[6], int rate_total, int delay);
  repeat (delay) @(posedge clk);
  write_share_shadows(weight, rate_total, 6'b101111, 6'b110000);
  csr_write(`SL_CSR_QOS_COMMIT, 32'h1);
  share_commit_start = u_apb.last_access_cycle;
  csr_poll(`SL_CSR_STATUS, 32'h1 << `SL_STATUS_QOS_PENDING, 32'h0);
  share_commit_end = u_apb.last_access_cycle;
  $display("[tb] QoS commit written in cycle %0d, seen done in cycle %0d", share_commit_start,
           share_commit_end);
  check(share_commit_end - share_commit_start <= 64 + 8, $sformatf(
        "QoS commit still pending %0d cycles after its write", share_commit_end - share_commit_start
        ));
endtask

task automatic test_share_commit();
  int weight_before[6] = '{8, 8, 4, 4, 4, 4};
  int weight_after[6] = '{4, 4, 8, 8, 4, 4};
  int cycles = 120000;
  int rate_total = share_rate_total(96);
  void'($value$plusargs("CYCLES=%d", cycles));
  apply_reset();
  boot();
  program_shares(weight_before, rate_total, 6'b101111, 6'b110000);
  program_mixed_watermarks();
  start_mixed_saturation();
  repeat (4000) @(posedge clk);
  fork
    commit_shares_at(weight_after, rate_total, cycles / 2);
    measure_shares(weight_before, weight_after, cycles);
  join
  disable fork;
  wait_idle();
  check_port_counters();
endtask

// Firewall commits of random window sets under saturated random traffic. The port accepts no
// address in the cycle after the FW_COMMIT access cycle, so a burst accepted in that access cycle
// or earlier is judged on the old set and every later one on the new set, with no cycle in doubt.
function automatic bit port_address_handshake(int port);
  case (port)
    0: return s_axi0_arvalid && s_axi0_arready || s_axi0_awvalid && s_axi0_awready;
    1: return s_axi1_arvalid && s_axi1_arready || s_axi1_awvalid && s_axi1_awready;
    2: return s_axi2_arvalid && s_axi2_arready || s_axi2_awvalid && s_axi2_awready;
    3: return s_axi3_arvalid && s_axi3_arready || s_axi3_awvalid && s_axi3_awready;
    4: return s_axi4_arvalid && s_axi4_arready || s_axi4_awvalid && s_axi4_awready;
    default: return s_axi5_arvalid && s_axi5_arready || s_axi5_awvalid && s_axi5_awready;
  endcase
endfunction

function automatic fw_set_t random_windows(bit [39:0] base, bit [39:0] span);
  fw_set_t windows;
  int pages = span >> 12;
  for (int w = 0; w < 4; w++) begin
    int first = $urandom_range(pages - 1, 0);
    int last = first + $urandom_range(pages / 2, 0);
    bit [1:0] enables = $urandom_range(3, 0);
    if (w == 0) enables = 2'b11;
    if ($urandom_range(3, 0) == 0) enables = 2'b00;
    windows.base[w]  = {enables, 2'b00, 28'(base[39:12] + first)};
    windows.limit[w] = {4'h0, 28'(base[39:12] + last)};
  end
  return windows;
endfunction

task automatic commit_firewall_exact(int port, fw_set_t windows);
  longint access;
  bit [31:0] data;
  for (int w = 0; w < 4; w++) begin
    csr_write(fw_base_address(port, w), windows.base[w]);
    csr_write(fw_base_address(port, w) + 4, windows.limit[w]);
  end
  csr_write(`SL_CSR_FW_COMMIT, 32'h1 << port);
  access = u_apb.last_access_cycle;
  model.fw_commit_started(port, windows, access + 1);
  model.fw_commit_seen(port, access);
  @(posedge clk);
  check(!port_address_handshake(port), $sformatf(
        "port %0d took an address in the cycle after its FW_COMMIT write", port));
  csr_read(`SL_CSR_STATUS, data);
  check(data[8+port] == 0, $sformatf(
        "FW_PENDING of port %0d still set %0d cycles after the commit write",
        port,
        u_apb.last_access_cycle - access
        ));
endtask

task automatic test_fw_commit_load();
  int bursts = 1500;
  int commits = 0;
  bit traffic_done = 0;
  void'($value$plusargs("BURSTS=%d", bursts));
  apply_reset();
  boot();
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_DECERR);
  fork
    begin
      fork
        random_traffic(0, bursts, 40, 40'h0, 40'h4_0000, 12, 15);
        random_traffic(1, bursts, 40, 40'h4_0000, 40'h4_0000, 12, 15);
        random_traffic(2, bursts, 40, 40'h8_0000, 40'h4_0000, 12, 15);
        random_traffic(3, bursts, 40, 40'hC_0000, 40'h4_0000, 12, 15);
        random_traffic(4, bursts, 70, 40'h10_0000, 40'h4_0000, 12, 15);
        random_traffic(5, bursts, 50, 40'h0, 40'h14_0000, 12, 15);
      join
      traffic_done = 1;
    end
    while (!traffic_done) begin
      int port = $urandom_range(5, 0);
      bit [39:0] base = (port == 5) ? 40'h0 : 40'h4_0000 * port;
      bit [39:0] span = (port == 5) ? 40'h14_0000 : 40'h4_0000;
      repeat ($urandom_range(400, 50)) @(posedge clk);
      if (traffic_done) break;
      commit_firewall_exact(port, random_windows(base, span));
      commits++;
    end
  join
  wait_idle();
  begin
    int decerr_total = 0;
    int bursts_total = 0;
    for (int p = 0; p < 6; p++) begin
      decerr_total += model.decerr_bursts[p];
      bursts_total += model.bursts_done[p];
    end
    $display("[tb] %0d firewall commits under saturated traffic, %0d of %0d bursts DECERR",
             commits, decerr_total, bursts_total);
    check(decerr_total > 0 && decerr_total < bursts_total, "no mix of DECERR and legal bursts");
  end
  check(commits >= 10, $sformatf("only %0d firewall commits", commits));
  check_port_counters();
endtask

// Each test runs in a fork of its own, so that Verilator makes it a separate coroutine. Without
// the fork every test is inlined into one function that the C++ compiler cannot finish.
task automatic run_load_test(string name, output bit found);
  found = 1;
  case (name)
    "stream_latency":
    fork
      test_stream_latency();
    join
    "stream_worst_bank":
    fork
      test_stream_worst_bank();
    join
    "util_seq":
    fork
      test_util_seq();
    join
    "util_mix":
    fork
      test_util_mix();
    join
    "share":
    fork
      test_share(0);
    join
    "share_one_sc":
    fork
      test_share(1);
    join
    "share_mix":
    fork
      test_share_mix();
    join
    "share_mix_weights":
    fork
      test_share_mix_weights(0);
    join
    "share_mix_weights_one_sc":
    fork
      test_share_mix_weights(1);
    join
    "share_commit":
    fork
      test_share_commit();
    join
    "fw_commit_load":
    fork
      test_fw_commit_load();
    join
    default: found = 0;
  endcase
endtask
