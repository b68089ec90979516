// Reads beside urgent row hits on the other rank, and aged writes behind younger row hits

// Stop flag of the streams, a module variable because Verilator gives processes forked with
// join_none their own copy of the task's automatic variables
bit share_streams_on = 0;
sl_tb_burst share_stream_reads[$];

// Bank X: subchannel 0, rank 0, bank group 2, bank 0
localparam int share_x_bank = 2 * 4 + 0;
localparam int share_x_row = 5;

// One streaming port keeping 16 single-line reads of row 5 of X outstanding, over 64 columns
task automatic x_row_reads(int port, int first_column);
  int column = 0;
  while (share_streams_on) begin
    sl_tb_burst b;
    while (share_streams_on && port_outstanding(port) >= 16) @(posedge clk);
    if (!share_streams_on) break;
    b = new(port, 0, address_at(0, 0, 2, 0, share_x_row, first_column + column), 1, 5, 1, 0);
    b.streaming = 1;
    submit(b);
    share_stream_reads.push_back(b);
    column = (column + 1) % 64;
  end
endtask

// RDs to X in [t0, t1), and the longest gap between two of them
function automatic int x_reads_between(int from, longint t0, longint t1, output int longest_gap);
  int count = 0;
  longint last = -1;
  longest_gap = 0;
  for (int i = from; i < u_ddr0.trace.size(); i++) begin
    if (u_ddr0.trace[i].t < t0 || u_ddr0.trace[i].t >= t1) continue;
    if (u_ddr0.trace[i].cmd != `SL_CMD_RD || !u_ddr0.trace[i].cs[0] ||
        u_ddr0.trace[i].bank != share_x_bank)
      continue;
    if (last >= 0 && u_ddr0.trace[i].t - last > longest_gap) longest_gap = u_ddr0.trace[i].t - last;
    last = u_ddr0.trace[i].t;
    count++;
  end
  return count;
endfunction

function automatic bit share_ports_idle();
  return port_idle(0) && port_idle(2) && port_idle(4) && port_idle(5);
endfunction

typedef struct {
  int port;
  int delay;
  int bg;
  int ba;
  int row;
  int column;
} share_read_plan_t;

// Best-effort reads of rank 1 while X takes an urgent RD every tCCD_L
// TIM1 sets CCD_L to 6, so the data bus is free four cycles in six. Each read of the plan is
// presented its delay after the streams start and must be answered within the bound, while the
// streams run. The streams go on for 200 cycles after the last answer, so that X's RDs are counted
// on both sides of it. A read still waiting at its bound stops the streams, so that the run ends.
task automatic be_beside_urgent_hits(string what, share_read_plan_t plan[$]);
  int bound = 500;
  int window_start = 400;
  int tail = 200;
  int from;
  int next = 0;
  int x_reads;
  int longest_gap;
  int expected_reads;
  int settle = 200;
  int before_worst = 0;
  int after_worst = 0;
  bit overdue = 0;
  longint start;
  longint stop;
  longint presented[$];
  sl_tb_burst reads[$];

  tim_value[1] = 32'h0602_0202;
  apply_reset();
  boot();
  check(address_at(0, 0, 2, 0, share_x_row, 3) == 40'h50_3100, $sformatf(
        "row 5 of X at 0x%0h under the reset map", address_at(0, 0, 2, 0, share_x_row, 3)));
  u_ddr0.trace_on = 1;
  from = u_ddr0.trace.size();
  share_stream_reads.delete();

  // Streams, then the plan's reads at their delays
  start = cycle;
  share_streams_on = 1;
  fork
    x_row_reads(0, 0);
    x_row_reads(2, 64);
  join_none
  forever begin
    bit waiting = 0;
    while (next < plan.size() && cycle >= start + plan[next].delay) begin
      share_read_plan_t read = plan[next];
      reads.push_back(read_burst(
                      read.port, address_at(0, 1, read.bg, read.ba, read.row, read.column), 1));
      presented.push_back(cycle);
      next++;
    end
    foreach (reads[i]) begin
      longint from_cycle = reads[i].t_accept >= 0 ? reads[i].t_accept : presented[i];
      if (reads[i].done) continue;
      waiting = 1;
      if (cycle - from_cycle > bound) overdue = 1;
    end
    if (overdue || next == plan.size() && !waiting) break;
    @(posedge clk);
  end
  if (!overdue) repeat (tail) @(posedge clk);
  stop = cycle;
  share_streams_on = 0;

  // Let the queues drain so that every read is answered
  for (int waited = 0; waited < 3000 && !share_ports_idle(); waited++) @(posedge clk);
  check(share_ports_idle(), $sformatf(
        "%s: reads still outstanding 3000 cycles after the streams stopped", what));

  // Best-effort reads: answered within the bound, before the streams stopped
  foreach (reads[i]) begin
    longint act = row_command_at(
        from, `SL_CMD_ACT, 1, plan[i].bg * 4 + plan[i].ba, plan[i].row, reads[i].t_accept
    );
    longint rd = column_time(from, `SL_CMD_RD, fold_of(reads[i].addr), 0);
    $display(
        "[tb] %s: %s AR in cycle %0d (%0d after the streams start), ACT %s, RD %s, first R %s after its AR, streams stopped %0d after it",
        what, reads[i].describe(), reads[i].t_accept, reads[i].t_accept - start, after_tick(
        act, reads[i].t_accept), after_tick(rd, reads[i].t_accept), after_tick(
        reads[i].t_first_valid, reads[i].t_accept), stop - reads[i].t_accept);
    check(reads[i].done && reads[i].resp == 0, $sformatf(
          "%s: %s not answered OKAY", what, reads[i].describe()));
    check(
        reads[i].t_first_valid >= 0 && reads[i].t_first_valid <= stop && reads[i].latency <= bound,
        $sformatf(
        "%s: %s not answered within %0d cycles of its AR while X takes urgent RDs (first R beat %s cycles after the AR, streams stopped %0d cycles after it)",
        what,
        reads[i].describe(),
        bound,
        after_tick(
            reads[i].t_first_valid, reads[i].t_accept
        ),
        stop - reads[i].t_accept
        ));
  end

  // X keeps its RD every tCCD_L over the window, and the streams keep their latency
  expected_reads = (stop - start - window_start) / u_ddr0.t_ccd_l;
  x_reads = x_reads_between(from, start + window_start, stop, longest_gap);
  $display("[tb] %s: %0d RDs to X in cycles %0d to %0d (%0d slots of tCCD_L), longest gap %0d",
           what, x_reads, start + window_start, stop, expected_reads, longest_gap);
  check(x_reads >= expected_reads - 1, $sformatf(
        "%s: X took %0d RDs in %0d cycles, expected one every %0d cycles (%0d)",
        what,
        x_reads,
        stop - start - window_start,
        u_ddr0.t_ccd_l,
        expected_reads
        ));
  foreach (share_stream_reads[i]) begin
    sl_tb_burst b = share_stream_reads[i];
    check(b.done && b.latency >= 0, $sformatf(
          "%s: streaming read %s not answered", what, b.describe()));
    if (b.t_accept >= start + settle && b.t_accept < reads[0].t_accept && b.latency > before_worst)
      before_worst = b.latency;
    if (b.t_accept >= reads[0].t_accept && b.t_accept < stop && b.latency > after_worst)
      after_worst = b.latency;
  end
  $display(
      "[tb] %s: %0d streaming reads, worst AR-to-first-R latency %0d cycles from cycle %0d to the first best-effort AR, %0d from it to the stop",
      what, share_stream_reads.size(), before_worst, start + settle, after_worst);
  check(after_worst <= before_worst + u_ddr0.t_ccd_l, $sformatf(
        "%s: streaming latency %0d cycles beside the best-effort reads, %0d before them",
        what,
        after_worst,
        before_worst
        ));
  u_ddr0.trace_on = 0;
  check_port_counters();
endtask

function automatic share_read_plan_t share_read(int port, int delay, int bg, int ba, int row,
                                                int column);
  share_read_plan_t read = '{port, delay, bg, ba, row, column};
  return read;
endfunction

task automatic test_stream_be_other_rank(int port);
  share_read_plan_t plan[$];
  plan.push_back(share_read(port, 400, 5, 0, 9, 5));
  check(address_at(0, 1, 5, 0, 9, 5) == 40'h98_5280, "rank-1 read not at 0x98_5280");
  be_beside_urgent_hits($sformatf("port %0d", port), plan);
endtask

// Delays 101 cycles apart take every phase of X's six-cycle RD pattern. Each read opens a new
// row, so it needs a PRE and an ACT as well.
task automatic test_stream_be_other_rank_offsets();
  share_read_plan_t plan[$];
  for (int k = 0; k < 6; k++) plan.push_back(share_read(4, 400 + 101 * k, 5, 0, 9 + k, 5 + k));
  be_beside_urgent_hits("delays 400 to 905", plan);
endtask

task automatic test_stream_be_other_rank_two_banks();
  share_read_plan_t plan[$];
  plan.push_back(share_read(4, 400, 5, 0, 9, 5));
  plan.push_back(share_read(4, 400, 6, 1, 9, 6));
  be_beside_urgent_hits("two banks", plan);
endtask

// ---------------------------------------------------------------------------
// Aged write behind younger row hits

// Single-line full writes to one row of bank Y, up to 8 waiting for admission
task automatic y_row_writes(int port, int rank, int bg, int ba, int row, int first_column,
                            int columns);
  int column = 0;
  while (share_streams_on) begin
    while (share_streams_on && port_outstanding(port) >= 8) @(posedge clk);
    if (!share_streams_on) break;
    void'(write_burst(port, address_at(0, rank, bg, ba, row, first_column + column), 1));
    column = (column + 1) % columns;
  end
endtask

// Bank Y (rank 0, bank group 3, bank 1) has row 20 open from four writes, and a write to row 30
// arrives before a stream of writes to row 20 starts. Once that older write is past WR_CAP, no WR
// of a younger write may reach Y ahead of the PRE it needs. Refresh is off, because a REFsb of Y
// would close the row and serve the older write whatever the order of the WRs.
task automatic wr_aged_row_order(bit both_ports);
  int write_cap = 64;
  int bound = 600;
  int rank = 0;
  int bg = 3;
  int ba = 1;
  int bank = bg * 4 + ba;
  int open_row = 20;
  int old_row = 30;
  int from;
  int younger = 0;
  longint t_act;
  longint t_wr;
  longint t_aged;
  longint t_old_act;
  longint t_pre = -1;
  longint stop;
  bit opener_fold[bit [30:0]];
  sl_tb_burst openers[$];
  sl_tb_burst older;
  sl_tb_burst check_read;
  string what = both_ports ? "both ports" : "port 4";

  ref_cfg[`SL_REF_CFG_EN] = 0;
  apply_reset();
  boot_with_schedule(`SL_SCHED_CFG0_RESET, write_cap);
  u_ddr0.trace_on = 1;
  from = u_ddr0.trace.size();

  // Row 20 opened, then the older write to row 30
  for (int c = 0; c < 4; c++) begin
    openers.push_back(write_burst(4, address_at(0, rank, bg, ba, open_row, c), 1));
    opener_fold[fold_of(openers[c].addr)] = 1;
  end
  wait_row_command(from, `SL_CMD_ACT, rank, bank, open_row, 0, 400, t_act);
  check(t_act >= 0, $sformatf("%s: no ACT of row %0d", what, open_row));
  older = write_burst(5, address_at(0, rank, bg, ba, old_row, 3), 1);
  for (int waited = 0; waited < bound && !older.done; waited++) @(posedge clk);
  check(older.done && older.resp == 0, $sformatf(
        "%s: no OKAY B for the older write within %0d cycles", what, bound));

  // Younger writes to row 20 until the older write's WR or the bound
  share_streams_on = 1;
  fork
    y_row_writes(4, rank, bg, ba, open_row, 4, both_ports ? 62 : 124);
    if (both_ports) y_row_writes(5, rank, bg, ba, open_row, 66, 62);
  join_none
  wait_column(from, `SL_CMD_WR, fold_of(older.addr), bound, t_wr);
  stop = cycle;
  share_streams_on = 0;
  for (int waited = 0; waited < 3000 && !(port_idle(4) && port_idle(5)); waited++) @(posedge clk);
  check(port_idle(4) && port_idle(5), $sformatf(
        "%s: writes still outstanding 3000 cycles after the stream stopped", what));
  wait_dram_idle();

  // The older write's PRE and ACT, and the younger WRs to Y between its cap and that PRE. The
  // B comes after the insert, so t_aged is never early; picks in flight get 3 more cycles.
  t_aged = older.t_done + write_cap + 1;
  t_old_act = row_command_at(from, `SL_CMD_ACT, rank, bank, old_row, older.t_done);
  if (t_old_act >= 0)
    for (int i = from; i < u_ddr0.trace.size() && u_ddr0.trace[i].t < t_old_act; i++)
      if (u_ddr0.trace[i].cmd == `SL_CMD_PRE && u_ddr0.trace[i].cs[rank] &&
        u_ddr0.trace[i].bank == bank && u_ddr0.trace[i].t > older.t_done)
        t_pre = u_ddr0.trace[i].t;
  for (int i = from; i < u_ddr0.trace.size(); i++) begin
    if (u_ddr0.trace[i].t <= t_aged + 3 || t_pre >= 0 && u_ddr0.trace[i].t >= t_pre) continue;
    if (u_ddr0.trace[i].cmd != `SL_CMD_WR || !u_ddr0.trace[i].cs[rank] ||
        u_ddr0.trace[i].bank != bank || opener_fold.exists(
            u_ddr0.trace[i].fold
        ))
      continue;
    younger++;
  end
  $display(
      "[tb] %s: older write B in cycle %0d, past WR_CAP %0d from %0d; PRE %s, ACT of row %0d %s, WR %s after its B; stream stopped %s; %0d WRs of younger writes to Y from its cap to its PRE",
      what, older.t_done, write_cap, t_aged, after_tick(t_pre, older.t_done), old_row, after_tick(
      t_old_act, older.t_done), after_tick(column_time(from, `SL_CMD_WR, fold_of(older.addr), 0),
                                           older.t_done), after_tick(stop, older.t_done), younger);
  check(t_wr >= 0, $sformatf(
        "%s: the older write to row %0d has no WR %0d cycles after its B while younger writes hit row %0d",
        what,
        old_row,
        bound,
        open_row
        ));
  check(t_pre < 0 || t_pre > t_aged, $sformatf(
        "%s: the older write's PRE in cycle %0d, before it was past WR_CAP (%0d), so the case was not built",
        what,
        t_pre,
        t_aged
        ));
  check(younger == 0, $sformatf(
        "%s: %0d WRs of younger writes to row %0d after the older write passed WR_CAP and before its PRE",
        what,
        younger,
        open_row
        ));

  // The older write reached the DRAM
  check_read = read_burst(3, older.addr, 1);
  wait_done(check_read);
  check_line_read(check_read, merged_line(0, older), 0, "read of the older write");
  u_ddr0.trace_on = 0;
endtask

task automatic run_rank_share_test(string name, output bit found);
  found = 1;
  case (name)
    "stream_be_other_rank":
    fork
      test_stream_be_other_rank(4);
    join
    "stream_be_other_rank_host":
    fork
      test_stream_be_other_rank(5);
    join
    "stream_be_other_rank_offsets":
    fork
      test_stream_be_other_rank_offsets();
    join
    "stream_be_other_rank_two_banks":
    fork
      test_stream_be_other_rank_two_banks();
    join
    "wr_aged_row_order":
    fork
      wr_aged_row_order(0);
    join
    "wr_aged_row_order_two_ports":
    fork
      wr_aged_row_order(1);
    join
    default: found = 0;
  endcase
endtask
