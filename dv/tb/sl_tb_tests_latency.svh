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

// A traced cycle relative to a tick, or "none"
function automatic string after_tick(longint t, longint tick);
  return t < 0 ? "none" : $sformatf("+%0d", t - tick);
endfunction

// Forced REFsb served on subchannel 0, counted by its refresh unit's bound checker (none in a
// build without the checkers, where a test that needs them then fails)
function automatic int forced_refsb_sc0();
`ifdef SL_TB_NO_CHECKERS
  return 0;
`else
  return dut.g_sc[0].u_ref.u_sl_ref_chk.forced_refsb_count;
`endif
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
  int refsb;
  int forced;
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
  int forced_from = forced_refsb_sc0();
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
  result.refsb = 0;
  for (int i = maint_from; i < u_ddr0.maint_log.size(); i++) begin
    if (u_ddr0.maint_log[i].cmd != `SL_CMD_REF || u_ddr0.maint_log[i].ab) continue;
    result.refsb++;
    if (u_ddr0.maint_log[i].t >= result.urgent && u_ddr0.maint_log[i].t < result.ref_x &&
        !(u_ddr0.maint_log[i].rank == rank && u_ddr0.maint_log[i].ba == ba))
      result.refs_before_x++;
  end
  result.forced = forced_refsb_sc0() - forced_from;

  // The case: R1's ACT is the pass (between the trigger and the pair, while R1 is urgent, matched
  // by the aggressor judge), R2 arrives after R1's RD with the row closed again, the pair starts
  // only once R2 is urgent and R2's ACT follows it, and the round is forced from before R2's
  // urgency (every REFsb of the trial counted as forced by the refresh checker), with two REFsb
  // of other groups and then X's own still to issue
  result.built = result.trigger >= 0 && result.pass > result.trigger &&
      result.pass >= urgent_from(r1) && result.rd1 > result.pass &&
      aggressor_acts_passed > passed && result.close > result.rd1 &&
      r2.t_accept > result.close && result.victim[0] >= result.urgent &&
      result.victim[1] > result.victim[0] && result.act2 > result.victim[1] &&
      result.rd2 > result.act2 && tick <= result.urgent && result.ref_x >= result.urgent &&
      result.refs_before_x >= 2 && result.refsb > 0 && result.forced >= result.refsb;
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
        "[tb] trial %0d, R2 %0d cycles after the close, cycles from the tick: trigger %s, pass %s, R1 RD %s, close %s, R2 urgent %s, victim ACTs %s and %s, R2 ACT %s, R2 RD %s, X's REFsb %s after %0d others, %0d of %0d REFsb forced; latency R1 %0d, R2 %0d%s",
        n, r2_delay, after_tick(result.trigger, tick), after_tick(result.pass, tick),
        after_tick(result.rd1, tick), after_tick(result.close, tick),
        after_tick(result.urgent, tick), after_tick(result.victim[0], tick),
        after_tick(result.victim[1], tick), after_tick(result.act2, tick),
        after_tick(result.rd2, tick), after_tick(result.ref_x, tick), result.refs_before_x,
        result.forced, result.refsb, result.latency1, result.latency2,
        result.built ? ", built" : "");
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

// Victim refresh between an urgent read's ACT and its RD
// Bank X (rank 0, bank group 6, bank address 2) and one or two lower banks of the same bank
// address (bank groups 0 and 1) are hammered. The aggressors of the lower banks are made first,
// and their victim refreshes hold X's back. X's aggressor follows x_offset cycles later, and a
// read to another row of X closes it. Eight streaming reads to that row, two per streaming port,
// are then held by the aggressor hold until they are urgent, and the first to become urgent takes
// the pass, which opens the row for all of them. Their RDs follow one another at the column slot,
// so a victim refresh of X that starts once the lower pairs are done can close the row under the
// later ones, and one whose first row started before the pass can close it under all of them.
// Trials step the offset so that the lower pairs end around the pass.
typedef struct {
  longint act;
  longint last_rd;
  longint lower_done;
  int reads;
  int urgent_reads;
  int hits;
  int worst;
  bit built;
} vr_act_rd_t;

// Row of the first ACT to a bank after a cycle, -1 when there is none
function automatic int next_act_row(int from, int rank, int bank, longint after);
  for (int i = from; i < u_ddr0.trace.size(); i++)
  if (u_ddr0.trace[i].t > after && u_ddr0.trace[i].cmd == `SL_CMD_ACT &&
      u_ddr0.trace[i].cs[rank] && u_ddr0.trace[i].bank == bank)
    return u_ddr0.trace[i].addr;
  return -1;
endfunction

task automatic vr_act_rd_trial(int rank, int ba, int x_bg, int lower_banks, int aggressor,
                               int x_offset, bit report, output vr_act_rd_t result);
  int x = x_bg * 4 + ba;
  int from = u_ddr0.trace.size();
  int passed = aggressor_acts_passed;
  longint t_lower;
  longint t_close;
  longint t_trigger;
  sl_tb_burst reads[$];

  // Aggressors of the lower banks, then X's, then the close of X's row
  for (int g = 0; g < lower_banks; g++)
  void'(read_burst(4, address_at(0, rank, g, ba, aggressor, 1), 1));
  wait_row_command(from, `SL_CMD_ACT, rank, (lower_banks - 1) * 4 + ba, aggressor, 0, 400,
                   t_lower);
  repeat (x_offset) @(posedge clk);
  void'(read_burst(5, address_at(0, rank, x_bg, ba, aggressor, 1), 1));
  void'(read_burst(5, address_at(0, rank, x_bg, ba, aggressor + 100, 1), 1));
  wait_row_command(from, `SL_CMD_ACT, rank, x, aggressor + 100, cycle, 400, t_close);
  for (int i = 0; i < 8; i++) begin
    sl_tb_burst b = new(i % 4, 0, address_at(0, rank, x_bg, ba, aggressor, 8 + i), 1, 5, 1, i / 4);
    b.streaming = 1;
    submit(b);
    reads.push_back(b);
  end
  foreach (reads[i]) wait_done(reads[i]);

  // The first ACT to the aggressor row after the trigger, and the end of the lower pairs
  t_trigger = row_command_at(from, `SL_CMD_ACT, rank, x, aggressor, 0);
  result.act = row_command_at(from, `SL_CMD_ACT, rank, x, aggressor, t_trigger + 1);
  result.lower_done = 0;
  for (int g = 0; g < lower_banks; g++) begin
    longint t = row_command_at(from, `SL_CMD_ACT, rank, g * 4 + ba, aggressor + 1, 0);
    t = t < 0 ? 1 << 30 : row_command_at(from, `SL_CMD_PRE, rank, g * 4 + ba, -1, t + 1);
    if (t < 0) t = 1 << 30;
    if (t > result.lower_done) result.lower_done = t;
  end

  // Victim-refresh commands of X between the shared ACT and the RD of every read that was urgent
  // by its RD: a victim row's ACT, or a PRE whose next ACT to X is a victim row's
  result.reads = 0;
  result.urgent_reads = 0;
  result.hits = 0;
  result.worst = 0;
  result.last_rd = -1;
  foreach (reads[i]) begin
    longint rd = column_time(from, `SL_CMD_RD, fold_of(reads[i].addr), 0);
    if (reads[i].latency > result.worst) result.worst = reads[i].latency;
    if (rd < 0 || result.act < 0 || reads[i].t_accept > result.act || rd < result.act) continue;
    result.reads++;
    if (urgent_from(reads[i]) > rd) continue;
    result.urgent_reads++;
    if (rd > result.last_rd) result.last_rd = rd;
    for (int k = from; k < u_ddr0.trace.size(); k++) begin
      int next_row;
      bit victim;
      if (u_ddr0.trace[k].t <= result.act || u_ddr0.trace[k].t >= rd ||
          !u_ddr0.trace[k].cs[rank] || u_ddr0.trace[k].bank != x)
        continue;
      next_row = u_ddr0.trace[k].cmd == `SL_CMD_PRE ?
          next_act_row(from, rank, x, u_ddr0.trace[k].t) : u_ddr0.trace[k].addr;
      victim = u_ddr0.trace[k].cmd inside {`SL_CMD_ACT, `SL_CMD_PRE} &&
          (next_row == aggressor - 1 || next_row == aggressor + 1);
      if (!victim) continue;
      result.hits++;
      fail($sformatf(
           "victim refresh %s of X in cycle %0d, between the ACT in cycle %0d and the RD in cycle %0d of the urgent read %s",
           u_ddr0.trace[k].cmd == `SL_CMD_ACT ? "ACT" : "PRE", u_ddr0.trace[k].t, result.act,
           rd, reads[i].describe()));
    end
  end

  // Built when the shared ACT is the pass, a victim row of X is still to come after it, and the
  // lower pairs are done before the last RD, so that from then on only X's pair was left to start
  result.built = t_trigger >= 0 && result.act > t_trigger && aggressor_acts_passed > passed &&
      row_command_at(from, `SL_CMD_ACT, rank, x, aggressor + 1, result.act) > result.act &&
      result.urgent_reads > 0 && result.lower_done < result.last_rd;
  if (report) print_trace(from, t_trigger - 40, t_trigger + 300, t_trigger, rank, ba);
endtask

task automatic test_stream_vr_act_rd();
  int trials = 12;
  int aggressor = 1200;
  int rank = 0;
  int ba = 2;
  int x_bg = 6;
  int built = 0;
  int hits = 0;
  int worst = 0;
  bit [31:0] cfg0 = `SL_RH_CFG0_RESET;
  void'($value$plusargs("TRIALS=%d", trials));

  // RFMsb are kept out of the case by activation thresholds that the hammer never reaches
  cfg0[`SL_RH_CFG0_RAA_IMT] = 500;
  cfg0[`SL_RH_CFG0_RAA_MMT] = 1000;
  rh_cfg0 = cfg0;
  rh_cfg1 = rh_cfg1_value(16);
  apply_reset();
  boot();
  u_ddr0.trace_on = 1;
  for (int n = 0; n < trials; n++) begin
    int lower_banks = 1 + n / 6;
    int x_offset = 8 * (n % 6) + 24 * (lower_banks - 1);
    vr_act_rd_t result;
    fork
      hammer_to_threshold(rank, x_bg, ba, aggressor, 16, 5);
      for (int g = 0; g < lower_banks; g++) hammer_to_threshold(rank, g, ba, aggressor, 16, 4);
    join
    wait_idle();
    repeat (50) @(posedge clk);
    vr_act_rd_trial(rank, ba, x_bg, lower_banks, aggressor, x_offset,
                    $test$plusargs("TRIAL_TRACE"), result);
    wait_idle();
    $display(
        "[tb] trial %0d, %0d lower banks, X's aggressor %0d cycles after theirs: pass ACT %0d shared by %0d reads, %0d urgent at their RD (last RD %0d), lower pairs done %0d, %0d victim commands between, worst latency %0d%s",
        n, lower_banks, x_offset, result.act, result.reads, result.urgent_reads, result.last_rd,
        result.lower_done, result.hits, result.worst, result.built ? ", built" : "");
    if (result.built) built++;
    hits += result.hits;
    if (result.worst > worst) worst = result.worst;
    u_ddr0.trace.delete();
  end
  u_ddr0.trace_on = 0;
  $display(
      "[tb] %0d of %0d trials built the case, %0d victim commands between an urgent ACT and its RD, worst streaming latency %0d",
      built, trials, hits, worst);
  check(built > 0, "no trial left X's pair free to start between a shared pass ACT and its RDs");
  check(worst <= 192, $sformatf("streaming latency %0d cycles exceeds 192", worst));
  report_maintenance();
  check_port_counters();
endtask

// Streaming reads with the tracker alone
// Four streaming ports at about 60% of peak, each walking upward through its own region, with
// Misra-Gries victim refresh at a low threshold and no other traffic
task automatic held_stream_source(int port, int period, int bursts);
  bit [39:0] base = (40'(port) << 28) + 64 * $urandom_range(1 << 20, 0);
  repeat (7 * port) @(posedge clk);
  for (int i = 0; i < bursts; i++) begin
    sl_tb_burst b = new(port, 0, base + 256 * i, 7, 5, 1, port);
    b.streaming = 1;
    submit(b);
    stream_bursts.push_back(b);
    repeat (period) @(posedge clk);
  end
endtask

task automatic test_stream_rh_held();
  int cycles = 14000;
  int period = 27;
  int over = 0;
  int victims;
  void'($value$plusargs("CYCLES=%d", cycles));
  rh_cfg0 = 32'h0000_0001;
  rh_cfg1 = 32'hFFFF_0010;
  apply_reset();
  boot();
  aggressor_acts_passed = 0;
  stream_bursts.delete();
  fork
    held_stream_source(0, period, cycles / period);
    held_stream_source(1, period, cycles / period);
    held_stream_source(2, period, cycles / period);
    held_stream_source(3, period, cycles / period);
  join
  wait_idle();
  foreach (stream_bursts[i]) begin
    check(stream_bursts[i].done && stream_bursts[i].latency >= 0, $sformatf(
          "streaming read %s not answered", stream_bursts[i].describe()));
    if (stream_bursts[i].latency > 192) over++;
  end
  victims = u_ddr0.victim_refreshes.sum() + u_ddr1.victim_refreshes.sum();
  $display(
      "[tb] streaming requests %0d, worst AR-to-first-R latency %0d cycles (target 192), %0d over 192, %0d victim refreshes",
      model.streaming_count, model.streaming_worst, over, victims);
  check(model.streaming_count == stream_bursts.size(), $sformatf(
        "%0d streaming requests measured of %0d", model.streaming_count, stream_bursts.size()));
  check(victims > 0, "no victim refresh during the run");
  check(model.streaming_worst <= 192, $sformatf(
        "streaming latency %0d cycles exceeds 192", model.streaming_worst));
  report_stream_misses();
  report_maintenance();
  check_port_counters();
endtask

// Two streaming reads to two rows of one bank with tRAS below tRCD
// Both arrive in one cycle on an idle controller, so the older one finds its row closed and the
// younger one needs that bank for another row. On subchannel 0 the bank must see exactly the
// older read's ACT and RD, then the younger read's PRE, ACT and RD.
task automatic test_stream_ras_livelock();
  bit [39:0] addr[2] = '{40'h00_0100, 40'h10_0100};
  int row[2] = '{0, 1};
  int bank = 2 * 4 + 0;
  bit [511:0] data[2];
  sl_tb_burst reads[2];
  int seen[$];
  int older;
  string text = "";

  tim_value[0] = 32'h1303_0606;
  apply_reset();
  boot(0);
  csr_write(`SL_CSR_SCHED_CFG1, 32'h0190_0000);
  foreach (addr[i]) begin
    data[i] = random_line();
    preload_line(addr[i][39:6], data[i]);
    check(addr[i] == address_at(0, 0, 2, 0, row[i], 0), $sformatf(
          "address 0x%0h is not row %0d of bank group 2, bank 0, rank 0, subchannel 0", addr[i],
          row[i]));
  end
  u_ddr0.trace_on = 1;
  csr_write(`SL_CSR_CTRL, 32'h1);

  // Both reads in one cycle
  foreach (reads[i]) begin
    reads[i] = new(i, 0, addr[i], 0, 5, 1, 0);
    reads[i].streaming = 1;
    submit(reads[i]);
  end
  for (int waited = 0; waited < 2000 && !(reads[0].done && reads[1].done); waited++)
    @(posedge clk);
  check(reads[0].t_accept >= 0 && reads[0].t_accept == reads[1].t_accept, $sformatf(
        "reads accepted in cycles %0d and %0d, not together", reads[0].t_accept,
        reads[1].t_accept));

  // Answers
  foreach (reads[i]) begin
    check(reads[i].done, $sformatf("%s not answered within 2000 cycles", reads[i].describe()));
    if (!reads[i].done) continue;
    check(reads[i].resp == 0 && reads[i].rdata.size() == 1 && reads[i].rdata[0] == data[i][255:0],
          $sformatf("%s answered resp %0d with wrong data", reads[i].describe(), reads[i].resp));
    check(reads[i].latency <= 192, $sformatf(
          "%s: AR-to-first-R latency %0d cycles, limit 192", reads[i].describe(),
          reads[i].latency));
  end

  // Commands to the bank, which must be ACT, RD, PRE, ACT, RD
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].cs[0] && u_ddr0.trace[i].bank == bank &&
      u_ddr0.trace[i].cmd inside {`SL_CMD_ACT, `SL_CMD_PRE, `SL_CMD_RD}) begin
    seen.push_back(i);
    if (seen.size() <= 12)
      text = {
        text,
        $sformatf(
            " %0d:%s%s",
            u_ddr0.trace[i].t,
            u_ddr0.trace[i].cmd == `SL_CMD_ACT ? "ACT" : u_ddr0.trace[i].cmd == `SL_CMD_PRE ? "PRE" : "RD",
            u_ddr0.trace[i].cmd == `SL_CMD_ACT ? $sformatf("(row %0d)", u_ddr0.trace[i].addr) : ""
        )
      };
  end
  $display("[tb] bank group 2, bank 0: %0d commands,%s", seen.size(), text);
  older = (seen.size() > 0 && u_ddr0.trace[seen[0]].addr == row[1]) ? 1 : 0;
  check(seen.size() == 5, $sformatf(
        "%0d ACT, PRE and RD commands to the bank, expected 5 (ACT, RD, PRE, ACT, RD)", seen.size()));
  if (seen.size() >= 5) begin
    check(u_ddr0.trace[seen[0]].cmd == `SL_CMD_ACT && u_ddr0.trace[seen[1]].cmd == `SL_CMD_RD &&
              u_ddr0.trace[seen[1]].fold == fold_of(addr[older]), $sformatf(
          "the read of row %0d, whose ACT came first, is not the next RD to the bank", row[older]));
    check(u_ddr0.trace[seen[2]].cmd == `SL_CMD_PRE, "no PRE after the first read's RD");
    check(u_ddr0.trace[seen[3]].cmd == `SL_CMD_ACT && u_ddr0.trace[seen[3]].addr == row[1-older],
          $sformatf("no ACT of row %0d after the PRE", row[1-older]));
    check(u_ddr0.trace[seen[4]].cmd == `SL_CMD_RD &&
              u_ddr0.trace[seen[4]].fold == fold_of(addr[1-older]), $sformatf(
          "the read of row %0d is not the RD after its ACT", row[1-older]));
  end
  $display("[tb] latency port 0 %0d, port 1 %0d cycles (limit 192)", reads[0].latency,
           reads[1].latency);
  u_ddr0.trace_on = 0;
endtask

// Urgent reads to rank 1 against a column stream on rank 0
// Ports 4 and 5 take turns along one sequential stream of 512-byte bursts over rank 0 (byte
// address bit 19 is the rank under the reset map, so every address with it set is skipped).
bit rank_stream_on = 0;

task automatic rank0_stream(int outstanding);
  bit [39:0] addr = 0;
  int port = 4;
  while (rank_stream_on) begin
    while (rank_stream_on && port_outstanding(port) >= outstanding) @(posedge clk);
    if (!rank_stream_on) break;
    void'(read_burst(port, addr, 15, 5, 1));
    addr += 512;
    if (addr[19]) addr += 40'h8_0000;
    port = port == 4 ? 5 : 4;
  end
endtask

// Single-beat streaming reads of random rank-1 lines, each line preloaded
task automatic rank1_reads(int port, int period, int count);
  for (int i = 0; i < count; i++) begin
    bit [33:0] line = model.map.line_of(
        $urandom_range(1, 0),
        1,
        $urandom_range(7, 0),
        $urandom_range(3, 0),
        $urandom_range((1 << model.map.row_bits) - 1, 0),
        $urandom_range(127, 0)
    );
    bit [39:0] addr = {line, 6'd0} + 32 * $urandom_range(1, 0);
    sl_tb_burst b;
    check(addr[19] == 1, $sformatf("rank-1 line at 0x%0h without byte address bit 19", addr));
    preload_line(line, random_line());
    b = new(port, 0, addr, 0, 5, 1, 0);
    b.streaming = 1;
    submit(b);
    stream_bursts.push_back(b);
    repeat (period) @(posedge clk);
  end
endtask

function automatic void check_rank1_reads(string what);
  int over = 0;
  foreach (stream_bursts[i]) begin
    check(stream_bursts[i].done && stream_bursts[i].latency >= 0, $sformatf(
          "streaming read %s not answered", stream_bursts[i].describe()));
    check(stream_bursts[i].latency <= 192, $sformatf(
          "%s: %s took %0d cycles from AR to first R, limit 192", what,
          stream_bursts[i].describe(), stream_bursts[i].latency));
    if (stream_bursts[i].latency > 192) over++;
  end
  check(model.streaming_count == stream_bursts.size(), $sformatf(
        "%0d streaming requests measured of %0d", model.streaming_count, stream_bursts.size()));
  $display(
      "[tb] %s: %0d streaming reads of rank 1, worst AR-to-first-R latency %0d cycles (limit 192), %0d over 192",
      what, stream_bursts.size(), model.streaming_worst, over);
  report_stream_misses();
endfunction

// Input A: best-effort bursts on rank 0, an urgent read of rank 1 every 100 cycles
task automatic test_stream_rank_starve_a();
  int count = 40;
  int period = 100;
  int rd_before[2];
  int rank0_rd[2];
  apply_reset();
  boot();
  stream_bursts.delete();
  rank_stream_on = 1;
  fork
    rank0_stream(16);
  join_none
  repeat (200) @(posedge clk);
  rd_before = '{u_ddr0.command_count[`SL_CMD_RD], u_ddr1.command_count[`SL_CMD_RD]};
  rank1_reads(0, period, count);
  rank0_rd = '{u_ddr0.command_count[`SL_CMD_RD] - rd_before[0],
               u_ddr1.command_count[`SL_CMD_RD] - rd_before[1]};
  rank_stream_on = 0;
  wait_idle();

  // The stream must have held rank 0 busy: RDs in at least 85% of the tCCD_S slots
  for (int sc = 0; sc < 2; sc++) begin
    real share = real'(rank0_rd[sc]) * u_ddr0.t_ccd_s / real'(count * period);
    $display("[tb] subchannel %0d: %0d RDs in %0d cycles, %0.1f%% of the tCCD_S slots", sc,
             rank0_rd[sc], count * period, 100.0 * share);
    check(share >= 0.85, $sformatf(
          "subchannel %0d: the rank-0 stream took only %0.1f%% of the column slots", sc,
          100.0 * share));
  end
  check_rank1_reads("input A");
  report_maintenance();
  check_port_counters();
endtask

// Input B: the scrubber at interval 0 walking rank 0, an urgent read of rank 1 every 300 cycles
task automatic test_stream_rank_starve_b();
  int count = 19;
  int period = 300;
  int rd_before;
  int scrub_rd;
  apply_reset();
  boot(0);
  csr_write(`SL_CSR_SCRUB_INTERVAL, 0);
  csr_write(`SL_CSR_RAS_CFG, 32'h7);
  csr_write(`SL_CSR_CTRL, 32'h1);
  stream_bursts.delete();
  rd_before = u_ddr0.command_count[`SL_CMD_RD] + u_ddr1.command_count[`SL_CMD_RD];
  repeat (period) @(posedge clk);
  rank1_reads(0, period, count);
  wait_idle();
  scrub_rd = u_ddr0.command_count[`SL_CMD_RD] + u_ddr1.command_count[`SL_CMD_RD] - rd_before -
      count;
  $display("[tb] %0d scrub RDs in %0d cycles", scrub_rd, (count + 1) * period);
  check(scrub_rd > 0, "the scrubber issued no RD");
  check_rank1_reads("input B");
  report_maintenance();
  check_port_counters(6'h01);
endtask

task automatic run_latency_test(string name, output bit found);
  found = 1;
  case (name)
    "stream_second_urgent":
    fork
      test_stream_second_urgent();
    join
    "stream_rh_held":
    fork
      test_stream_rh_held();
    join
    "stream_vr_act_rd":
    fork
      test_stream_vr_act_rd();
    join
    "stream_ras_livelock":
    fork
      test_stream_ras_livelock();
    join
    "stream_rank_starve_a":
    fork
      test_stream_rank_starve_a();
    join
    "stream_rank_starve_b":
    fork
      test_stream_rank_starve_b();
    join
    default: found = 0;
  endcase
endtask
