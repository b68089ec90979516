// Streaming latency cases built on one bank

// Earliest cycle at which a streaming read accepted in cycle t is urgent: queue entry on the
// unloaded path, then STREAM_CAP + 1 cycles of age
function automatic longint urgent_from(sl_tb_burst b);
  return b.t_accept + 6 + u_ddr0.stream_cap + 1;
endfunction

// First row command of subchannel 0 at or after a cycle, to one bank of a rank (bank = bg * 4 +
// ba) and, for an ACT, to one row (-1: any). -1 when there is none.
function automatic longint row_command_at(int from, int cmd, int rank, int bank, int row,
                                          longint after);
  for (int i = from; i < u_ddr0.trace.size(); i++)
  if (u_ddr0.trace[i].t >= after && u_ddr0.trace[i].cmd == cmd && u_ddr0.trace[i].cs[rank] &&
      u_ddr0.trace[i].bank == bank && (row < 0 || u_ddr0.trace[i].addr == row))
    return u_ddr0.trace[i].t;
  return -1;
endfunction

// First REFsb of subchannel 0 to one rank and bank address at or after a cycle
function automatic longint refsb_at(int from, int rank, int ba, longint after);
  for (int i = from; i < u_ddr0.maint_log.size(); i++)
  if (u_ddr0.maint_log[i].t >= after && u_ddr0.maint_log[i].cmd == `SL_CMD_REF &&
      !u_ddr0.maint_log[i].ab && u_ddr0.maint_log[i].rank == rank && u_ddr0.maint_log[i].ba == ba)
    return u_ddr0.maint_log[i].t;
  return -1;
endfunction

task automatic wait_row_command(int from, int cmd, int rank, int bank, int row, longint after,
                                int limit, output longint t);
  t = row_command_at(from, cmd, rank, bank, row, after);
  for (int waited = 0; waited < limit && t < 0; waited++) begin
    @(posedge clk);
    t = row_command_at(from, cmd, rank, bank, row, after);
  end
endtask

task automatic wait_column(int from, int cmd, bit [30:0] fold, int limit, output longint t);
  t = column_time(from, cmd, fold, 0);
  for (int waited = 0; waited < limit && t < 0; waited++) begin
    @(posedge clk);
    t = column_time(from, cmd, fold, 0);
  end
endtask

// Commands of bank group bg's bank address ba on one rank, and every REF and RFM, for debugging
function automatic void print_trace(int from, longint t0, longint t1, longint origin, int rank,
                                    int ba);
  for (int i = from; i < u_ddr0.trace.size(); i++) begin
    int t = u_ddr0.trace[i].t;
    if (t < t0 || t > t1) continue;
    if (u_ddr0.trace[i].cmd inside {`SL_CMD_REF, `SL_CMD_RFM} ||
        u_ddr0.trace[i].cs[rank] && u_ddr0.trace[i].bank % 4 == ba)
      $display("[tb]   %0d (tick+%0d): cmd %0d cs %0d bank %0d addr 0x%0h", t, t - origin,
               u_ddr0.trace[i].cmd, u_ddr0.trace[i].cs, u_ddr0.trace[i].bank, u_ddr0.trace[i].addr);
  end
endfunction

// Best-effort row misses on port 4 over both ranks, keeping the banks of the REFsb groups open,
// away from the hammered banks (rank 1, bank address 3, bank groups 5 to 7)
task automatic open_banks_traffic(int port);
  while (maint_traffic) begin
    int rank, bg, ba;
    while (maint_traffic && port_outstanding(port) >= 4) @(posedge clk);
    if (!maint_traffic) break;
    do begin
      rank = $urandom_range(1, 0);
      bg   = $urandom_range(7, 0);
      ba   = $urandom_range(3, 0);
    end while (rank == 1 && ba == 3 && bg >= 5);
    void'(read_burst(port, address_at(0, rank, bg, ba, $urandom_range(600, 500),
                                      $urandom_range(127, 0)), 1));
    @(posedge clk);
  end
endtask

// Second urgent read to an aggressor row whose pass is used
// Bank X (rank 1, bank group 7, bank address 3) has its REFsb last in the round, after the REFsb
// of three groups of each rank. Banks Y1 and Y2 of the same group lie below X, so their victim
// refreshes go first and hold X's pair back. At the tick, with DEBIT_CAP 1 forcing the round:
// - the aggressors of Y1, Y2 and X are made, and a read to another row of X closes X's
//   aggressor row;
// - the first streaming read R1 to that row waits for its age cap and takes the pass;
// - a read to a third row of X closes the aggressor row again, and after r2_delay cycles the
//   second streaming read R2 to it arrives. It is held until X's pair is done, and the forced
//   REFsb of the other groups and of X's group are due while it waits.
typedef struct {
  longint trigger;
  longint pass;
  longint rd1;
  longint close;
  longint urgent;
  longint victim[2];
  longint act2;
  longint rd2;
  longint ref_x;
  int refs_before_x;
  int latency1;
  int latency2;
  bit built;
} second_urgent_t;

task automatic second_urgent_trial(int rank, int ba, int x_bg, int y_bg[2], int aggressor,
                                   longint tick, int r2_delay, output second_urgent_t result);
  int x = x_bg * 4 + ba;
  int from = u_ddr0.trace.size();
  int maint_from = u_ddr0.maint_log.size();
  int passed = aggressor_acts_passed;
  longint t_close1;
  sl_tb_burst r1, r2;

  // Aggressors, then the close of X's
  for (int i = 0; i < 2; i++)
  void'(read_burst(5, address_at(0, rank, y_bg[i], ba, aggressor, 1), 1));
  void'(read_burst(5, address_at(0, rank, x_bg, ba, aggressor, 1), 1));
  void'(read_burst(5, address_at(0, rank, x_bg, ba, aggressor + 100, 1), 1));
  wait_row_command(from, `SL_CMD_ACT, rank, x, aggressor + 100, tick, 400, t_close1);

  // R1, which takes the pass
  r1 = new(0, 0, address_at(0, rank, x_bg, ba, aggressor, 8), 1, 5, 1, 0);
  r1.streaming = 1;
  submit(r1);
  wait_column(from, `SL_CMD_RD, fold_of(r1.addr), 400, result.rd1);

  // Close again, then R2
  void'(read_burst(5, address_at(0, rank, x_bg, ba, aggressor + 101, 1), 1));
  wait_row_command(from, `SL_CMD_ACT, rank, x, aggressor + 101, result.rd1, 400, result.close);
  repeat (r2_delay) @(posedge clk);
  r2 = new(1, 0, address_at(0, rank, x_bg, ba, aggressor, 16), 1, 5, 1, 1);
  r2.streaming = 1;
  submit(r2);
  wait_done(r2);
  wait_done(r1);

  // Events seen on the DFI
  result.urgent = urgent_from(r2);
  result.latency1 = r1.latency;
  result.latency2 = r2.latency;
  result.rd2 = column_time(from, `SL_CMD_RD, fold_of(r2.addr), 0);
  result.trigger = row_command_at(from, `SL_CMD_ACT, rank, x, aggressor, tick);
  result.pass = row_command_at(from, `SL_CMD_ACT, rank, x, aggressor, result.trigger + 1);
  result.victim[0] = row_command_at(from, `SL_CMD_ACT, rank, x, aggressor - 1, tick);
  result.victim[1] = row_command_at(from, `SL_CMD_ACT, rank, x, aggressor + 1, tick);
  result.act2 = row_command_at(from, `SL_CMD_ACT, rank, x, aggressor, result.pass + 1);
  result.ref_x = refsb_at(maint_from, rank, ba, tick);
  result.refs_before_x = 0;
  for (int i = maint_from; i < u_ddr0.maint_log.size(); i++)
  if (u_ddr0.maint_log[i].cmd == `SL_CMD_REF && !u_ddr0.maint_log[i].ab &&
      u_ddr0.maint_log[i].t >= result.urgent && u_ddr0.maint_log[i].t < result.ref_x &&
      !(u_ddr0.maint_log[i].rank == rank && u_ddr0.maint_log[i].ba == ba))
    result.refs_before_x++;

  // The case: R1's ACT is the pass (between the trigger and the pair, while R1 is urgent, matched
  // by the aggressor judge), R2 arrives after R1's RD with the row closed again, the pair starts
  // only once R2 is urgent and R2's ACT follows it, and the round is forced from before R2's
  // urgency, with two REFsb of other groups and then X's own still to issue
  result.built = result.trigger >= 0 && result.pass > result.trigger &&
      result.pass >= urgent_from(r1) && result.rd1 > result.pass &&
      aggressor_acts_passed > passed && result.close > result.rd1 &&
      r2.t_accept > result.close && result.victim[0] >= result.urgent &&
      result.victim[1] > result.victim[0] && result.act2 > result.victim[1] &&
      result.rd2 > result.act2 && tick <= result.urgent && result.ref_x >= result.urgent &&
      result.refs_before_x >= 2;
endtask

task automatic test_stream_second_urgent();
  int refi = tim_value[6][15:0];
  int trials = 8;
  int aggressor = 1000;
  int rank = 1;
  int ba = 3;
  int x_bg = 7;
  int y_bg[2] = '{5, 6};
  int built = 0;
  int worst = 0;
  int worst_built = 0;
  longint idle_ref[4];
  longint first_tick;
  bit [31:0] cfg0 = `SL_RH_CFG0_RESET;
  void'($value$plusargs("TRIALS=%d", trials));

  // RFMsb are kept out of the case by activation thresholds that the hammer never reaches
  cfg0[`SL_RH_CFG0_RAA_IMT] = 500;
  cfg0[`SL_RH_CFG0_RAA_MMT] = 1000;
  rh_cfg0 = cfg0;
  ref_cfg = ref_cfg_value(1, 1, 0);
  rh_cfg1 = rh_cfg1_value(16);
  apply_reset();
  boot();
  for (int a = 0; a < 4; a++) first_refresh(0, 0, a, idle_ref[a]);
  first_tick = idle_ref[0];
  for (int a = 1; a < 4; a++) if (idle_ref[a] < first_tick) first_tick = idle_ref[a];
  u_ddr0.trace_on = 1;

  for (int n = 0; n < trials; n++) begin
    longint tick = first_tick + refi * (3 * n + 3);
    int r2_delay = 6 * (n % 8);
    second_urgent_t result;
    fork
      hammer_to_threshold(rank, x_bg, ba, aggressor, 16, 5);
      begin
        hammer_to_threshold(rank, y_bg[0], ba, aggressor, 16, 4);
        hammer_to_threshold(rank, y_bg[1], ba, aggressor, 16, 4);
      end
    join
    check(cycle < tick - 200, $sformatf("hammer reads of trial %0d still running at %0d", n, cycle));
    wait_until(tick - 150);
    maint_traffic = 1;
    fork
      open_banks_traffic(4);
    join_none
    wait_until(tick);
    second_urgent_trial(rank, ba, x_bg, y_bg, aggressor, tick, r2_delay, result);
    maint_traffic = 0;
    disable fork;
    wait_idle();
    $display(
        "[tb] trial %0d, R2 %0d cycles after the close: tick+%0d trigger, +%0d pass, +%0d R1 RD, +%0d close, +%0d R2 urgent, +%0d/+%0d victim ACTs, +%0d R2 ACT, +%0d R2 RD, +%0d X's REFsb after %0d others; latency R1 %0d, R2 %0d%s",
        n, r2_delay, result.trigger - tick, result.pass - tick, result.rd1 - tick,
        result.close - tick, result.urgent - tick, result.victim[0] - tick,
        result.victim[1] - tick, result.act2 - tick, result.rd2 - tick, result.ref_x - tick,
        result.refs_before_x, result.latency1, result.latency2, result.built ? ", built" : "");
    if ($test$plusargs("TRIAL_TRACE")) print_trace(0, tick, tick + 400, tick, rank, ba);
    check(result.latency1 >= 0 && result.latency1 <= 192, $sformatf(
          "trial %0d: first urgent read latency %0d cycles exceeds 192", n, result.latency1));
    check(result.latency2 >= 0 && result.latency2 <= 192, $sformatf(
          "trial %0d: second urgent read latency %0d cycles exceeds 192", n, result.latency2));
    if (result.latency2 > worst) worst = result.latency2;
    if (result.built) begin
      built++;
      if (result.latency2 > worst_built) worst_built = result.latency2;
    end
    u_ddr0.trace.delete();
  end
  u_ddr0.trace_on = 0;
  $display(
      "[tb] second urgent read: worst latency %0d cycles (limit 192), %0d of %0d trials built the case, worst of them %0d",
      worst, built, trials, worst_built);
  check(built > 0, "no trial built the case of a second urgent read held for the victim pair");
  report_maintenance();
  check_port_counters();
endtask

task automatic run_latency_test(string name, output bit found);
  found = 1;
  case (name)
    "stream_second_urgent":
    fork
      test_stream_second_urgent();
    join
    default: found = 0;
  endcase
endtask
