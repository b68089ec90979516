// Directed tests for the refresh, row-hammer and read queue coverage bins

// Lines of one subchannel and rank, preloaded with random data
task automatic preload_rank_lines(int sc, int rank, int count, int first_row,
                                  ref bit [39:0] addr[$], ref bit [511:0] data[$]);
  for (int i = 0; i < count; i++) begin
    bit [ 39:0] where = address_at(sc, rank, i % 8, (i / 8) % 4, first_row + i, 3 * i % 128);
    bit [511:0] line = random_line();
    preload_line(where[39:6], line);
    addr.push_back(where);
    data.push_back(line);
  end
endtask

task automatic read_back_lines(int port, bit [39:0] addr[$], bit [511:0] data[$], string what);
  sl_tb_burst r[$];
  foreach (addr[i]) r.push_back(read_burst(port, addr[i], 1));
  foreach (r[i]) begin
    wait_done(r[i]);
    check_line_read(r[i], data[i], 0, $sformatf("%s line %0d", what, i));
  end
endtask

// REFab of one rank in a subchannel's log from a position on, as DFI cycles
function automatic void refab_times(int sc, int from, int rank, output longint t[$]);
  int size = sc ? u_ddr1.maint_log.size() : u_ddr0.maint_log.size();
  t.delete();
  for (int i = from; i < size; i++) begin
    if (sc ? (u_ddr1.maint_log[i].cmd == `SL_CMD_REF && u_ddr1.maint_log[i].ab &&
              u_ddr1.maint_log[i].rank == rank) :
        (u_ddr0.maint_log[i].cmd == `SL_CMD_REF && u_ddr0.maint_log[i].ab &&
         u_ddr0.maint_log[i].rank == rank))
      t.push_back(sc ? u_ddr1.maint_log[i].t : u_ddr0.maint_log[i].t);
  end
endfunction

// ---------------------------------------------------------------------------
// Postponed REFab

// With SB_MODE 0 each unit of refresh is one REFab, postponable while the debit is 1 or more, and
// it waits while a streaming read to its rank is queued. Streaming row hits keep rank 0 of both
// subchannels busy for six intervals under a DEBIT_CAP of 8, so the debit climbs without forcing.
// Once the reads stop, the idle rank catches up with REFab one tRFC1 apart, the first ones with
// the debit at 2 or more.
task automatic test_cover_bins_postponed_refab();
  int refi = 400;
  int intervals = 6;
  int rfc1;
  int from[2];
  bit [39:0] addr[$];
  bit [511:0] data[$];
  tim_value[6][`SL_TIM6_REFI] = refi;
  ref_cfg = ref_cfg_value(0, 8, 4);
  apply_reset();
  boot();
  rfc1 = u_ddr0.t_rfc1;
  for (int sc = 0; sc < 2; sc++) preload_rank_lines(sc, 0, 8, 3000, addr, data);

  // Streaming hits on rank 0
  maint_traffic = 1;
  for (int p = 0; p < 4; p++)
  fork
    automatic int port = p;
    row_hit_reader(port, port % 2, 0, port, 0, 400, 6, 1);
    row_hit_reader(port, port % 2, 0, port + 4, 1, 400, 6, 1);
  join_none
  repeat (refi) @(posedge clk);
  from[0] = u_ddr0.maint_log.size();
  from[1] = u_ddr1.maint_log.size();
  repeat ((intervals - 1) * refi) @(posedge clk);

  for (int sc = 0; sc < 2; sc++) begin
    longint held[$];
    refab_times(sc, from[sc], 0, held);
    $display("[tb] subchannel %0d: %0d REFab of rank 0 in %0d intervals of streaming reads", sc,
             held.size(), intervals - 1);
    check(held.size() <= intervals - 3, $sformatf(
          "subchannel %0d: %0d REFab of rank 0 in %0d intervals, so the streaming reads did not hold its refresh back",
          sc,
          held.size(),
          intervals - 1
          ));
    from[sc] = sc ? u_ddr1.maint_log.size() : u_ddr0.maint_log.size();
  end
  stop_traffic();
  disable fork;
  repeat (4 * (rfc1 + 40)) @(posedge clk);

  // Catch-up: at least two REFab of rank 0, each one tRFC1 or more after the one before
  for (int sc = 0; sc < 2; sc++) begin
    longint t[$];
    refab_times(sc, from[sc], 0, t);
    $display("[tb] subchannel %0d: REFab of rank 0 after the streaming reads at %p", sc, t);
    check(t.size() >= 2, $sformatf(
          "subchannel %0d: %0d REFab of rank 0 after the streaming reads, expected the postponed ones",
          sc,
          t.size()
          ));
    for (int i = 1; i < t.size(); i++)
    check(t[i] - t[i-1] >= rfc1, $sformatf(
          "subchannel %0d: REFab of rank 0 at %0d and %0d, closer than tRFC1 %0d",
          sc,
          t[i-1],
          t[i],
          rfc1
          ));
    if (t.size() >= 2)
      check(
          t[1] - t[0] <= rfc1 + 100, $sformatf(
          "subchannel %0d: second REFab of an idle rank %0d cycles after the first", sc, t[1] - t[0]
          ));
  end
  check(maint_count(0, 0, `SL_CMD_REF, 0) + maint_count(1, 0, `SL_CMD_REF, 0) == 0,
        "REFsb with SB_MODE 0");

  read_back_lines(5, addr, data, "rank 0");
  wait_dram_idle();
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// RFMsb forced at RAA_MMT

// Streaming row misses on the eight banks of rank 0, bank address 0, keep a streaming read to
// that set queued at all times, so its RFMsb, requested at RAA_IMT 4 and not forced, never
// issues. Each read opens its row, and a bank's activation count goes on to RAA_MMT 12, where its
// ACTs are held and the RFMsb is forced. STREAM_CAP is raised out of reach, because this load
// is far above the streaming load of the latency bound. Both subchannels run the same traffic.
task automatic stream_misses(int port, int sc, int rank, int ba, int max_outstanding);
  while (maint_traffic) begin
    sl_tb_burst b;
    while (maint_traffic && port_outstanding(port) >= max_outstanding) @(posedge clk);
    if (!maint_traffic) break;
    b = new(
        port,
        0,
        address_at(
            sc,
            rank,
            $urandom_range(
                7, 0
            ),
            ba,
            2000 + $urandom_range(
                511, 0
            ),
            $urandom_range(
                127, 0)
        ),
        1,
        5,
        1,
        port
    );
    b.streaming = 1;
    submit(b);
    hit_stream_bursts.push_back(b);
    @(posedge clk);
  end
endtask

task automatic test_cover_bins_rfm_at_mmt();
  int imt = 4;
  int mmt = 12;
  int limit = 40000;
  int bank = bank_index(0, 0, 0);
  int from[2];
  longint forced[2] = '{-1, -1};
  bit [31:0] cfg0 = `SL_RH_CFG0_RESET;
  bit [31:0] cfg1 = `SL_SCHED_CFG1_RESET;
  cfg0[`SL_RH_CFG0_RAA_IMT] = imt;
  cfg0[`SL_RH_CFG0_RAA_MMT] = mmt;
  rh_cfg0 = cfg0;
  watchdog_limit = 120000;
  apply_reset();
  boot();
  cfg1[`SL_SCHED_STREAM_CAP] = 2000;
  csr_write(`SL_CSR_SCHED_CFG1, cfg1);
  u_ddr0.trace_on = 1;
  u_ddr1.trace_on = 1;
  from[0] = u_ddr0.maint_log.size();
  from[1] = u_ddr1.maint_log.size();

  maint_traffic = 1;
  for (int p = 0; p < 4; p++)
  fork
    automatic int port = p;
    stream_misses(port, port / 2, 0, 0, 8);
  join_none

  // Until each subchannel has shown a forced RFMsb of the set
  for (int waited = 0; waited < limit && (forced[0] < 0 || forced[1] < 0); waited++) begin
    @(posedge clk);
    for (int sc = 0; sc < 2; sc++) begin
      int size = sc ? u_ddr1.maint_log.size() : u_ddr0.maint_log.size();
      for (int i = from[sc]; i < size && forced[sc] < 0; i++)
      forced_rfm_time(sc, i, mmt, forced[sc]);
      from[sc] = size;
    end
  end
  repeat (200) @(posedge clk);
  stop_traffic();
  disable fork;

  for (int sc = 0; sc < 2; sc++) begin
    check(forced[sc] >= 0, $sformatf(
          "subchannel %0d: no RFMsb of rank 0 bank address 0 with an activation count at RAA_MMT %0d",
          sc,
          mmt
          ));
    if (forced[sc] >= 0) check_rfm_spacing(sc, forced[sc]);
  end
  foreach (hit_stream_bursts[i]) begin
    sl_tb_burst b = hit_stream_bursts[i];
    bit okay = b.done && b.rresp_beats.size() == 2;
    foreach (b.rresp_beats[n]) okay &= b.rresp_beats[n] == 0;
    check(okay, $sformatf("%s: not answered OKAY", b.describe()));
  end
  $display("[tb] streaming requests %0d, worst AR-to-first-R latency %0d cycles",
           model.streaming_count, model.streaming_worst);
  finish_hammer(bank, 0, 1);
endtask

// An RFMsb at a log position whose banks' highest count is RAA_MMT or more, as its DFI cycle
function automatic void forced_rfm_time(int sc, int i, int mmt, inout longint t);
  int cmd = sc ? u_ddr1.maint_log[i].cmd : u_ddr0.maint_log[i].cmd;
  int rank = sc ? u_ddr1.maint_log[i].rank : u_ddr0.maint_log[i].rank;
  int ba = sc ? u_ddr1.maint_log[i].ba : u_ddr0.maint_log[i].ba;
  bit ab = sc ? u_ddr1.maint_log[i].ab : u_ddr0.maint_log[i].ab;
  int count = sc ? u_ddr1.maint_log[i].count : u_ddr0.maint_log[i].count;
  if (cmd == `SL_CMD_RFM && !ab && rank == 0 && ba == 0 && count >= mmt) begin
    t = sc ? u_ddr1.maint_log[i].t : u_ddr0.maint_log[i].t;
    $display("[tb] subchannel %0d: RFMsb at %0d with activation count %0d", sc, t, count);
  end
endfunction

// No ACT to a bank of rank 0, bank address 0 within tRFMsb of the RFMsb, and ACTs to the set
// resume afterwards
function automatic void check_rfm_spacing(int sc, longint t);
  int t_rfmsb = sc ? u_ddr1.t_rfmsb : u_ddr0.t_rfmsb;
  int size = sc ? u_ddr1.trace.size() : u_ddr0.trace.size();
  int acts_after = 0;
  for (int i = 0; i < size; i++) begin
    int cmd = sc ? u_ddr1.trace[i].cmd : u_ddr0.trace[i].cmd;
    int b = sc ? u_ddr1.trace[i].bank : u_ddr0.trace[i].bank;
    int when = sc ? u_ddr1.trace[i].t : u_ddr0.trace[i].t;
    if (cmd != `SL_CMD_ACT || b / 32 != 0 || b % 4 != 0 || when < t) continue;
    check(when >= t + t_rfmsb, $sformatf(
          "subchannel %0d: ACT to bank %0d at %0d, %0d cycles after the RFMsb at %0d",
          sc,
          b,
          when,
          when - t,
          t
          ));
    acts_after++;
  end
  check(acts_after > 0, $sformatf("subchannel %0d: no ACT to the set after the forced RFMsb", sc));
endfunction

// ---------------------------------------------------------------------------
// Full read queue

// Row misses to one bank from four ports, 24 lines each, arrive far faster than the bank drains
// them (one line per tRC), so the subchannel's read queue fills to its 64 entries. The ports are
// made best-effort, every port gives up its read guarantee and BE_RD_CAP is raised to the queue
// depth, because otherwise the unused guarantees and the best-effort cap would keep entries free.
// One subchannel at a time, since RQ_LIMIT counts a port's entries in both.
task automatic open_read_queue();
  bit [31:0] cfg = `SL_QOS_CFG_RESET;
  cfg[`SL_QOS_CFG_BE_RD_CAP] = 64;
  csr_write(`SL_CSR_QOS_CFG, cfg);
  csr_write(`SL_CSR_QOS_CLASS, 32'h0);
  for (int p = 0; p < 6; p++) begin
    bit [31:0] value = `SL_QOS_PORT_RESET;
    value[`SL_QOS_PORT_RQ_GUAR] = 0;
    csr_write(`SL_CSR_QOS_PORT0 + 4 * p, value);
  end
  csr_write(`SL_CSR_QOS_COMMIT, 32'h1);
  csr_poll(`SL_CSR_STATUS, 32'h1 << `SL_STATUS_QOS_PENDING, 32'h0);
endtask

// Row misses to one bank of a subchannel, spread over a set of ports, then the data checked.
// Returns the most lines that were accepted at the ports and had no RD on the DFI yet.
task automatic read_bank_rows(int sc, int first_port, int ports, int lines, output int ahead);
  sl_tb_burst r[$];
  bit [511:0] data[$];
  int rd_base = sc ? u_ddr1.command_count[`SL_CMD_RD] : u_ddr0.command_count[`SL_CMD_RD];
  ahead = 0;
  for (int i = 0; i < lines; i++) begin
    bit [39:0] where = address_at(sc, 0, 3, 2, 1000 + i, 5 + i % 64);
    data.push_back(random_line());
    preload_line(where[39:6], data[i]);
  end
  for (int i = 0; i < lines; i++)
    r.push_back(read_burst(first_port + i % ports, address_at(sc, 0, 3, 2, 1000 + i, 5 + i % 64), 1
                ));
  for (int done = 0; done < r.size();) begin
    int accepted = 0;
    int rds = (sc ? u_ddr1.command_count[`SL_CMD_RD] : u_ddr0.command_count[`SL_CMD_RD]) - rd_base;
    @(posedge clk);
    done = 0;
    foreach (r[i]) begin
      if (r[i].t_accept >= 0) accepted++;
      if (r[i].done) done++;
    end
    if (accepted - rds > ahead) ahead = accepted - rds;
  end
  $display("[tb] subchannel %0d, ports %0d to %0d: at most %0d lines accepted ahead of their RD",
           sc, first_port, first_port + ports - 1, ahead);
  foreach (r[i]) check_line_read(r[i], data[i], 0, $sformatf("subchannel %0d line %0d", sc, i));
  check(
      (sc ? u_ddr1.command_count[`SL_CMD_RD] : u_ddr0.command_count[`SL_CMD_RD]) - rd_base ==
        r.size(),
      $sformatf("subchannel %0d: RD count differs from the %0d lines read", sc, r.size()));
endtask

task automatic test_cover_bins_rq_full();
  apply_reset();
  boot();
  open_read_queue();
  for (int sc = 0; sc < 2; sc++) begin
    int ahead;
    read_bank_rows(sc, 2, 4, 96, ahead);
    check(ahead >= 64, $sformatf(
          "subchannel %0d: at most %0d lines accepted ahead of their RD, fewer than the queue depth 64",
          sc,
          ahead
          ));
  end
  wait_dram_idle();
  report_maintenance();
  check_port_counters();
endtask

// One best-effort port alone, with RQ_LIMIT 64, no guarantees and BE_RD_CAP 64, reads 48 rows of
// one bank. Each line needs only a slot of the port's 64-line return buffer and room in the read
// queue, so nearly all 48 should be admitted long before the bank has served them.
task automatic test_cover_bins_rq_one_port();
  int ahead;
  apply_reset();
  boot();
  open_read_queue();
  read_bank_rows(0, 5, 1, 48, ahead);
  check(
      ahead >= 40, $sformatf(
      "one port: at most %0d of its 48 lines accepted ahead of their RD, expected 40 or more", ahead
      ));
  wait_dram_idle();
  check_port_counters();
endtask

task automatic run_cover_bins_test(string name, output bit found);
  found = 1;
  case (name)
    "bins_postponed_refab":
    fork
      test_cover_bins_postponed_refab();
    join
    "bins_rfm_at_mmt":
    fork
      test_cover_bins_rfm_at_mmt();
    join
    "bins_rq_full":
    fork
      test_cover_bins_rq_full();
    join
    "bins_rq_one_port":
    fork
      test_cover_bins_rq_one_port();
    join
    default: found = 0;
  endcase
endtask
