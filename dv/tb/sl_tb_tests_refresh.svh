// Refresh and self-refresh tests

bit maint_traffic = 0;

function automatic bit [31:0] ref_cfg_value(bit sb_mode, int debit_cap, int pullin);
  bit [31:0] value = 0;
  value[`SL_REF_CFG_EN] = 1;
  value[`SL_REF_CFG_SB_MODE] = sb_mode;
  value[`SL_REF_CFG_DEBIT_CAP] = debit_cap;
  value[`SL_REF_CFG_PULLIN] = pullin;
  return value;
endfunction

// Reads that hit one open row, keeping a few of them queued at all times
task automatic row_hit_reader(int port, int sc, int rank, int bg, int ba, int row,
                              int max_outstanding = 6, bit streaming = 0);
  int column = 0;
  while (maint_traffic) begin
    sl_tb_burst b;
    while (maint_traffic && port_outstanding(port) >= max_outstanding) @(posedge clk);
    if (!maint_traffic) break;
    b = new(port, 0, address_at(sc, rank, bg, ba, row, column), 1, 5, 1, port);
    b.streaming = streaming;
    submit(b);
    column = (column + 1) % 128;
    @(posedge clk);
  end
endtask

// Single lines on random rows of the banks of one rank, so that banks keep opening and closing
task automatic row_miss_traffic(int port, int sc, int rank, int write_pct, int max_outstanding = 8);
  while (maint_traffic) begin
    bit [39:0] where;
    while (maint_traffic && port_outstanding(port) >= max_outstanding) @(posedge clk);
    if (!maint_traffic) break;
    where = address_at(
        sc,
        rank,
        $urandom_range(
            7, 0
        ),
        $urandom_range(
            3, 0
        ),
        $urandom_range(
            600, 500
        ),
        $urandom_range(
            127, 0)
    );
    if ($urandom_range(99, 0) < write_pct) void'(write_burst(port, where, 1));
    else void'(read_burst(port, where, 1));
    @(posedge clk);
  end
endtask

// Random bursts of one port until the traffic flag drops
task automatic background_traffic(int port, int write_pct, bit [39:0] base, bit [39:0] span,
                                  int max_outstanding = 6);
  while (maint_traffic) begin
    while (maint_traffic && port_outstanding(port) >= max_outstanding) @(posedge clk);
    if (!maint_traffic) break;
    submit(random_burst(port, $urandom_range(99, 0) < write_pct, base, span, 7));
    repeat ($urandom_range(4, 1)) @(posedge clk);
  end
endtask

task automatic stop_traffic();
  maint_traffic = 0;
  repeat (2) @(posedge clk);
  wait_idle();
endtask

// DFI cycle of the first REF of one rank of subchannel 0 after a log position, waiting for it
task automatic first_refresh(int from, int rank, int ba, output longint t, input int limit = 20000);
  t = -1;
  for (int waited = 0; waited < limit && t < 0; waited++) begin
    for (int i = from; i < u_ddr0.maint_log.size(); i++)
    if (u_ddr0.maint_log[i].cmd == `SL_CMD_REF && u_ddr0.maint_log[i].rank == rank &&
        (ba < 0 || (!u_ddr0.maint_log[i].ab && u_ddr0.maint_log[i].ba == ba))) begin
      t = u_ddr0.maint_log[i].t;
      break;
    end
    if (t < 0) @(posedge clk);
  end
  check(t >= 0, $sformatf("no REF to rank %0d within %0d cycles", rank, limit));
endtask

// Refreshes of one bank address of a rank since a log position, a REFab counting for all four
function automatic int refreshes_of(int sc, int from, int rank, int ba);
  int n = 0;
  int size = sc ? u_ddr1.maint_log.size() : u_ddr0.maint_log.size();
  for (int i = from; i < size; i++) begin
    int cmd = sc ? u_ddr1.maint_log[i].cmd : u_ddr0.maint_log[i].cmd;
    int r = sc ? u_ddr1.maint_log[i].rank : u_ddr0.maint_log[i].rank;
    bit ab = sc ? u_ddr1.maint_log[i].ab : u_ddr0.maint_log[i].ab;
    int a = sc ? u_ddr1.maint_log[i].ba : u_ddr0.maint_log[i].ba;
    if (cmd == `SL_CMD_REF && r == rank && (ab || a == ba)) n++;
  end
  return n;
endfunction

// Every bank address of every rank got one refresh per tick of the debit timer, give or take the
// one in progress at either end
function automatic void check_refresh_per_tick(int from0, int from1, int ticks, string what);
  for (int sc = 0; sc < 2; sc++)
  for (int rank = 0; rank < 2; rank++)
  for (int ba = 0; ba < 4; ba++) begin
    int n = refreshes_of(sc, sc ? from1 : from0, rank, ba);
    check(n >= ticks - 1 && n <= ticks + 1, $sformatf(
          "%s: subchannel %0d rank %0d bank address %0d refreshed %0d times in %0d intervals",
          what,
          sc,
          rank,
          ba,
          n,
          ticks
          ));
  end
endfunction

task automatic wait_until(longint t);
  while (cycle < t) @(posedge clk);
endtask

// ---------------------------------------------------------------------------
// Debit at its cap as a frame window opens

// With DEBIT_CAP 1 and PULLIN 0 the refresh of each interval is forced at the timer tick, which
// the first refresh of an idle controller shows. The frame edges then sweep across the tick. With
// streaming set, the reset DEBIT_CAP 4 is kept and streaming reads on every bank address of both
// ranks hold the postponable refresh back, so the debit climbs to the cap and stays there, and
// each tick forces a refresh as before. REFab pulled in through gaps of the streams leave credit
// for later intervals, so there the count per interval is left to the device model's rule.
task automatic test_ref_cap_frame(bit streaming);
  int refi = tim_value[6][15:0];
  longint tick;
  int ticks = 20;
  int warmup = streaming ? 7 : 2;
  ref_cfg = streaming ? `SL_REF_CFG_RESET : ref_cfg_value(1, 1, 0);
  ref_window = 400;
  apply_reset();
  boot();
  first_refresh(0, 0, -1, tick);

  maint_traffic = 1;
  fork
    background_traffic(5, 50, 40'h40_0000, 40'h2_0000);
    background_traffic(4, 70, 40'h48_0000, 40'h2_0000);
  join_none
  if (streaming)
    for (int p = 0; p < 4; p++)
    fork
      automatic int port = p;
      row_hit_reader(port, 0, port / 2, 2 * (port % 2), 0, 400, 4, 1);
      row_hit_reader(port, 0, port / 2, 2 * (port % 2) + 1, 1, 400, 4, 1);
      row_hit_reader(port, 1, port / 2, 2 * (port % 2), 2, 400, 4, 1);
      row_hit_reader(port, 1, port / 2, 2 * (port % 2) + 1, 3, 400, 4, 1);
      row_hit_reader(port, 0, 1 - port / 2, 4 + 2 * (port % 2), 2, 400, 4, 1);
      row_hit_reader(port, 0, 1 - port / 2, 5 + 2 * (port % 2), 3, 400, 4, 1);
      row_hit_reader(port, 1, 1 - port / 2, 4 + 2 * (port % 2), 0, 400, 4, 1);
      row_hit_reader(port, 1, 1 - port / 2, 5 + 2 * (port % 2), 1, 400, 4, 1);
    join_none

  for (int phase = 0; phase < 2; phase++) begin
    int from0, from1, ref_ab;
    longint base = tick + refi * (phase * (ticks + 2) + warmup);
    if (phase == 1) csr_write(`SL_CSR_REF_WINDOW, 100);
    wait_until(base - refi / 2);
    from0 = u_ddr0.maint_log.size();
    from1 = u_ddr1.maint_log.size();
    for (int n = 0; n < ticks; n++) begin
      wait_until(base + refi * n + (n - ticks / 2) - 4);
      frame_pulse();
    end
    wait_until(base + refi * ticks - refi / 2);
    ref_ab = maint_count(0, from0, `SL_CMD_REF, 1) + maint_count(1, from1, `SL_CMD_REF, 1);
    $display("[tb] window of %0d cycles swept across %0d ticks: %0d REFab, %0d REFsb",
             phase ? 100 : 400, ticks, ref_ab, maint_count(0, from0, `SL_CMD_REF, 0) + maint_count(
             1, from1, `SL_CMD_REF, 0));
    if (!streaming)
      check_refresh_per_tick(from0, from1, ticks, $sformatf(
                             "window of %0d cycles", phase ? 100 : 400));
    if (phase == 0)
      check(ref_ab > 0, "no forced refresh made as a REFab although the REFab fits the window");
    else check(ref_ab == 0, "REFab issued although it does not fit the window");
  end
  stop_traffic();
  read_back(5, 40'h40_0000, 512);
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// Forced refresh against the pick pipeline (ordering-model counterexamples)

typedef enum {
  PICK_REF_AFTER_COMMAND,
  PICK_REFRESH_PRE_BESIDE_HIT,
  PICK_REFRESH_HOLDS_HITS
} pick_refresh_case_e;

task automatic test_pick_refresh(pick_refresh_case_e kind);
  int refi = tim_value[6][15:0];
  int ticks = 20;
  longint idle_ref[4];
  longint first_tick;
  int from_log;
  int from1;
  int contested = 0;
  int forced_waits[$];
  ref_cfg = ref_cfg_value(1, 1, 0);
  apply_reset();
  boot();

  // Idle round of rank 0 shows the tick
  for (int ba = 0; ba < 4; ba++) first_refresh(0, 0, ba, idle_ref[ba]);
  first_tick = idle_ref[0];
  for (int ba = 1; ba < 4; ba++) if (idle_ref[ba] < first_tick) first_tick = idle_ref[ba];
  $display("[tb] idle round of rank 0 at %0d %0d %0d %0d", idle_ref[0], idle_ref[1], idle_ref[2],
           idle_ref[3]);

  maint_traffic = 1;
  case (kind)
    PICK_REF_AFTER_COMMAND:
    fork
      row_miss_traffic(4, 0, 0, 30, 12);
      row_miss_traffic(5, 0, 0, 0, 12);
      row_miss_traffic(0, 0, 0, 0, 6);
    join_none
    PICK_REFRESH_PRE_BESIDE_HIT:
    for (int g = 0; g < 8; g++)
    fork
      automatic int bg = g;
      row_hit_reader(bg % 4, 0, 0, bg, bg % 4, 300 + bg, 4, 1);
    join_none
    default:
    for (int p = 0; p < 4; p++)
    fork
      automatic int port = p;
      row_hit_reader(port, 0, 0, 0, 0, 321, 6, 1);
    join_none
  endcase

  wait_until(first_tick + refi - refi / 2);
  u_ddr0.trace.delete();
  u_ddr0.trace_on = 1;
  from_log = u_ddr0.maint_log.size();
  from1 = u_ddr1.maint_log.size();
  wait_until(first_tick + refi * (ticks + 1) - refi / 2);
  check_refresh_per_tick(from_log, from1, ticks, "forced refresh at every tick");
  u_ddr0.trace_on = 0;
  maint_traffic   = 0;
  disable fork;
  repeat (2) @(posedge clk);
  wait_idle();

  // Commands around every REF to rank 0
  for (int i = 0; i < u_ddr0.trace.size(); i++) begin
    int ref_t;
    int ba;
    bit busy = 0;
    if (u_ddr0.trace[i].cmd != `SL_CMD_REF || !u_ddr0.trace[i].cs[0]) continue;
    ref_t = u_ddr0.trace[i].t;
    ba = u_ddr0.trace[i].bank % 4;
    for (int j = (i > 64 ? i - 64 : 0); j < u_ddr0.trace.size() && j < i + 8; j++) begin
      int t = u_ddr0.trace[j].t;
      bit same_rank = u_ddr0.trace[j].cs[0];
      bit same_banks = same_rank && u_ddr0.trace[j].bank % 4 == ba;
      if (j == i || !same_rank) continue;
      check(t != ref_t + 1, $sformatf(
            "command %0d to rank 0 in the cycle after the REF at %0d", u_ddr0.trace[j].cmd, ref_t));
      check(t != ref_t - 1, $sformatf(
            "REF at %0d in the cycle after command %0d to its rank", ref_t, u_ddr0.trace[j].cmd));
      if (t == ref_t && u_ddr0.trace[j].cmd inside {`SL_CMD_RD, `SL_CMD_WR})
        fail($sformatf("REF at %0d beside a column command to its rank", ref_t));
      if (same_banks && t < ref_t && t >= ref_t - 24) busy = 1;
    end
    if (busy) contested++;
  end

  // The RD and the PRE of one bank never share a cycle
  for (int i = 0; i < u_ddr0.trace.size(); i++)
    if (u_ddr0.trace[i].cmd == `SL_CMD_PRE)
      for (int j = (i > 4 ? i - 4 : 0); j < u_ddr0.trace.size() && j < i + 4; j++)
        if (u_ddr0.trace[j].t == u_ddr0.trace[i].t && u_ddr0.trace[j].cmd inside {`SL_CMD_RD, `SL_CMD_WR})
          check(
              !(u_ddr0.trace[j].cs == u_ddr0.trace[i].cs &&
              u_ddr0.trace[j].bank == u_ddr0.trace[i].bank),
              $sformatf(
              "PRE and column command to bank %0d in cycle %0d",
              u_ddr0.trace[i].bank,
              u_ddr0.trace[i].t
              ));

  // Hits held from the forced cycle to the REF of the hit bank, which follows its closing PRE
  if (kind == PICK_REFRESH_HOLDS_HITS)
    for (int n = 1; n <= ticks; n++) begin
      longint forced = first_tick + refi * n;
      longint ref_t = -1;
      longint last_pre = -1;
      for (int i = 0; i < u_ddr0.trace.size() && ref_t < 0; i++)
      if (u_ddr0.trace[i].cmd == `SL_CMD_REF && u_ddr0.trace[i].cs[0] &&
          u_ddr0.trace[i].bank % 4 == 0 && u_ddr0.trace[i].t >= forced)
        ref_t = u_ddr0.trace[i].t;
      check(ref_t >= 0, $sformatf("no REFsb of bank address 0 after the tick at %0d", forced));
      if (ref_t < 0) continue;
      forced_waits.push_back(ref_t - forced);
      for (int i = 0; i < u_ddr0.trace.size(); i++) begin
        int t = u_ddr0.trace[i].t;
        if (t < forced - 200) continue;
        if (t > ref_t) break;
        if (!u_ddr0.trace[i].cs[0] || u_ddr0.trace[i].bank % 4 != 0) continue;
        if (t > forced && t < ref_t)
          check(!(u_ddr0.trace[i].cmd inside {`SL_CMD_RD, `SL_CMD_ACT}), $sformatf(
                "command %0d to bank %0d at %0d, after the refresh was forced at %0d and before its REF at %0d",
                u_ddr0.trace[i].cmd,
                u_ddr0.trace[i].bank,
                t,
                forced,
                ref_t
                ));
        if (u_ddr0.trace[i].cmd == `SL_CMD_PRE && t < ref_t) last_pre = t;
      end
      check(ref_t - forced <= u_ddr0.t_ras + u_ddr0.t_rp + u_ddr0.t_rtp + 6, $sformatf(
            "forced REFsb %0d cycles after the tick at %0d", ref_t - forced, forced));
      check(last_pre < 0 || ref_t - last_pre <= u_ddr0.t_rp + 4, $sformatf(
            "REFsb at %0d, %0d cycles after the last PRE of its banks", ref_t, ref_t - last_pre));
    end

  $display(
      "[tb] %0d REFs to rank 0 in %0d intervals, %0d with a command to their banks in the 24 cycles before",
      maint_count(0, from_log, `SL_CMD_REF, -1, 0), ticks, contested);
  if (forced_waits.size() > 0) begin
    int worst = 0;
    foreach (forced_waits[i]) if (forced_waits[i] > worst) worst = forced_waits[i];
    $display("[tb] forced REFsb of the hit bank: worst %0d cycles after the idle tick", worst);
  end
  check(contested > 0, "no refresh met a command to its banks");
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// Frame windows

task automatic test_ref_window();
  int refi = tim_value[6][15:0];
  int len = 600;
  int from0, from1;
  longint first_edge;
  bit extended = 0;
  ref_cfg = ref_cfg_value(1, 4, 8);
  ref_window = len;
  apply_reset();
  boot();

  // No window for ten intervals, streaming reads on every bank address of both ranks
  maint_traffic = 1;
  for (int p = 0; p < 4; p++)
  fork
    automatic int port = p;
    row_hit_reader(port, 0, port / 2, 2 * (port % 2), 0, 400, 4, 1);
    row_hit_reader(port, 0, port / 2, 2 * (port % 2) + 1, 1, 400, 4, 1);
    row_hit_reader(port, 1, port / 2, 2 * (port % 2), 2, 400, 4, 1);
    row_hit_reader(port, 1, port / 2, 2 * (port % 2) + 1, 3, 400, 4, 1);
  join_none
  from0 = u_ddr0.maint_log.size();
  from1 = u_ddr1.maint_log.size();
  repeat (10 * refi) @(posedge clk);
  stop_traffic();
  disable fork;
  $display("[tb] ten intervals with no window: %0d REFab, %0d REFsb", maint_count(
           0, from0, `SL_CMD_REF, 1) + maint_count(1, from1, `SL_CMD_REF, 1), maint_count(
           0, from0, `SL_CMD_REF, 0) + maint_count(1, from1, `SL_CMD_REF, 0));
  check(maint_count(0, from0, `SL_CMD_REF, 1) + maint_count(1, from1, `SL_CMD_REF, 1) == 0,
        "REFab with no frame window");
  for (int sc = 0; sc < 2; sc++)
    for (int rank = 0; rank < 2; rank++)
      check(maint_count(sc, sc ? from1 : from0, `SL_CMD_REF, 0, rank) > 0, $sformatf(
            "no REFsb on subchannel %0d rank %0d in ten intervals", sc, rank));

  // A second edge inside the window restarts it
  maint_traffic = 1;
  fork
    background_traffic(5, 50, 40'h50_0000, 40'h1_0000);
  join_none
  from0 = u_ddr0.maint_log.size();
  @(posedge clk);
  first_edge = cycle + 1;
  frame_pulse();
  repeat (300) @(posedge clk);
  frame_pulse();
  repeat (len + 400) @(posedge clk);
  for (int i = from0; i < u_ddr0.maint_log.size(); i++)
    if (u_ddr0.maint_log[i].cmd == `SL_CMD_REF && u_ddr0.maint_log[i].ab &&
      u_ddr0.maint_log[i].t - 1 + u_ddr0.t_rfc1 > first_edge + len + 10)
      extended = 1;
  $display("[tb] restarted window: %0d REFab on subchannel 0", maint_count(0, from0, `SL_CMD_REF, 1
           ));
  check(extended, "no REFab ran past the end of the first window after the restarting edge");

  // Windows of 600 and 150 cycles, REFab only where it fits
  from0 = u_ddr0.maint_log.size();
  from1 = u_ddr1.maint_log.size();
  for (int f = 0; f < 8; f++) begin
    if (f == 4) csr_write(`SL_CSR_REF_WINDOW, 150);
    repeat (2500) @(posedge clk);
    frame_pulse();
  end
  repeat (2500) @(posedge clk);
  check(maint_count(0, from0, `SL_CMD_REF, 1) + maint_count(1, from1, `SL_CMD_REF, 1) > 0,
        "no REFab in eight frame windows");
  stop_traffic();
  disable fork;
  read_back(5, 40'h50_0000, 256);
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// Self-refresh under traffic

function automatic bit ranks_in_self_refresh(int sc);
  bit [1:0] used = sc ? u_ddr1.ranks_used : u_ddr0.ranks_used;
  for (int r = 0; r < 2; r++)
  if (used[r] && !(sc ? u_ddr1.rank_sr[r] : u_ddr0.rank_sr[r])) return 0;
  return 1;
endfunction

task automatic test_self_refresh();
  bit [31:0] status;
  int refi = tim_value[6][15:0];
  apply_reset();
  boot();
  for (int round = 0; round < 2; round++) begin
    bit [39:0] base = 40'h60_0000 + 40'h4_0000 * round;
    sl_tb_burst queued[$];
    int sre0 = u_ddr0.sre_count + u_ddr1.sre_count;
    int polls = 0;

    // Data written before entry
    for (int i = 0; i < 64; i++) void'(write_burst(i % 6, base + 512 * i, 15));
    maint_traffic = 1;
    fork
      background_traffic(4, 60, base + 40'h2_0000, 40'h1_0000);
      background_traffic(5, 40, base + 40'h3_0000, 40'h1_0000);
    join_none
    repeat (500) @(posedge clk);

    // Entry while traffic is still arriving
    csr_write(`SL_CSR_CTRL, 32'h1 | (32'h1 << `SL_CTRL_SR_REQ));
    do begin
      csr_read(`SL_CSR_STATUS, status);
      polls++;
      if (status[`SL_STATUS_SR_ACTIVE0])
        check(ranks_in_self_refresh(0), "SR_ACTIVE0 set before every rank of subchannel 0 got SRE");
      if (status[`SL_STATUS_SR_ACTIVE1])
        check(ranks_in_self_refresh(1), "SR_ACTIVE1 set before every rank of subchannel 1 got SRE");
    end while ((!status[`SL_STATUS_SR_ACTIVE0] || !status[`SL_STATUS_SR_ACTIVE1]) && polls < 4000);
    check(status[`SL_STATUS_SR_ACTIVE0] && status[`SL_STATUS_SR_ACTIVE1], $sformatf(
          "SR_ACTIVE not set after SR_REQ, STATUS 0x%08h", status));
    check(u_ddr0.sre_count + u_ddr1.sre_count - sre0 == 4, $sformatf(
          "%0d SRE for four ranks", u_ddr0.sre_count + u_ddr1.sre_count - sre0));

    // Requests queued during self-refresh, then three intervals in it
    for (int i = 0; i < 16; i++) queued.push_back(read_burst(i % 4, base + 512 * i, 15));
    for (int i = 0; i < 8; i++)
    queued.push_back(write_burst(i % 4, base + 40'h1_0000 + 512 * i, 7));
    repeat (3 * refi) @(posedge clk);
    csr_read(`SL_CSR_STATUS, status);
    check(status[`SL_STATUS_SR_ACTIVE0] && status[`SL_STATUS_SR_ACTIVE1], $sformatf(
          "SR_ACTIVE cleared during self-refresh, STATUS 0x%08h", status));
    check(ranks_in_self_refresh(0) && ranks_in_self_refresh(1), "a rank left self-refresh");

    // Exit
    csr_write(`SL_CSR_CTRL, 32'h1);
    polls = 0;
    do begin
      csr_read(`SL_CSR_STATUS, status);
      polls++;
    end while ((status[`SL_STATUS_SR_ACTIVE0] || status[`SL_STATUS_SR_ACTIVE1]) && polls < 4000);
    check(!status[`SL_STATUS_SR_ACTIVE0] && !status[`SL_STATUS_SR_ACTIVE1], $sformatf(
          "SR_ACTIVE still set after SR_REQ was cleared, STATUS 0x%08h", status));
    check(!ranks_in_self_refresh(0) && !ranks_in_self_refresh(1),
          "SR_ACTIVE cleared before the first SRX of its subchannel");
    repeat (20) @(posedge clk);
    check(u_ddr0.srx_count + u_ddr1.srx_count == u_ddr0.sre_count + u_ddr1.sre_count,
          "SRX count differs from SRE count");
    foreach (queued[i]) wait_done(queued[i]);
    repeat (2000) @(posedge clk);
    stop_traffic();
    disable fork;
    read_back(0, base, 512);
  end
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// All-bank refresh only, under random traffic

task automatic test_ref_sb_mode0();
  int refi = tim_value[6][15:0];
  int from0, from1;
  ref_cfg = ref_cfg_value(0, 4, 4);
  frame_period = 7000;
  apply_reset();
  boot();
  from0 = u_ddr0.maint_log.size();
  from1 = u_ddr1.maint_log.size();
  for (int p = 0; p < 6; p++) set_backpressure(p, 70 + 5 * p, p);
  maint_traffic = 1;
  fork
    background_traffic(0, 50, 40'h0, 40'h1_0000);
    background_traffic(1, 50, 40'h0, 40'h1_0000);
    background_traffic(2, 40, 40'h8000, 40'h1_0000);
    background_traffic(3, 40, 40'h10_0000, 40'h4_0000);
    background_traffic(4, 70, 40'h0, 40'h20_0000);
    background_traffic(5, 50, 40'h4000, 40'h1000);
  join_none
  repeat (12 * refi) @(posedge clk);
  stop_traffic();
  disable fork;
  for (int p = 0; p < 6; p++) set_backpressure(p, 100, 0);
  read_back(0, 40'h0, 1024);
  check(maint_count(0, from0, `SL_CMD_REF, 0) + maint_count(1, from1, `SL_CMD_REF, 0) == 0,
        "REFsb with SB_MODE 0");
  for (int sc = 0; sc < 2; sc++)
    for (int rank = 0; rank < 2; rank++)
      check(maint_count(sc, sc ? from1 : from0, `SL_CMD_REF, 1, rank) > 0, $sformatf(
            "no REFab on subchannel %0d rank %0d", sc, rank));
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// Reset during refresh

typedef enum {
  RESET_IN_REFAB,
  RESET_IN_ROUND,
  RESET_IN_SELF_REFRESH
} refresh_reset_e;

task automatic test_ref_reset(refresh_reset_e kind);
  sl_tb_burst w, r;
  bit [31:0] status;
  int from;
  longint t;
  case (kind)
    RESET_IN_REFAB: ref_cfg = ref_cfg_value(0, 4, 4);
    RESET_IN_ROUND: ref_cfg = ref_cfg_value(1, 1, 0);
    default: ;
  endcase
  apply_reset();
  boot();
  maint_traffic = 1;
  fork
    background_traffic(0, 50, 40'h80_0000, 40'h1_0000);
    background_traffic(5, 50, 40'h88_0000, 40'h1_0000);
  join_none
  repeat (1000) @(posedge clk);
  from = u_ddr0.maint_log.size();

  case (kind)
    RESET_IN_REFAB: begin
      first_refresh(from, 0, -1, t);
      wait_until(t + 30);
      check(u_ddr0.maint_log[from].ab, "first refresh with SB_MODE 0 is not a REFab");
      $display("[tb] reset 30 cycles into the REFab at %0d", t);
    end
    RESET_IN_ROUND: begin
      first_refresh(from, 0, -1, t);
      wait_until(t + 1);
      $display("[tb] reset with %0d REFsb of the forced round issued on subchannel 0", maint_count(
               0, from, `SL_CMD_REF, 0));
    end
    default: begin
      csr_write(`SL_CSR_CTRL, 32'h1 | (32'h1 << `SL_CTRL_SR_REQ));
      csr_poll(`SL_CSR_STATUS, 32'h3 << `SL_STATUS_SR_ACTIVE0, 32'h3 << `SL_STATUS_SR_ACTIVE0);
      repeat (100) @(posedge clk);

      // The ranks stay in self-refresh over the reset, so the init table leaves it first
      init_table.push_front('{`SL_CMD_SRX, 3, 0, 0, u_ddr0.t_xs + 8});
      $display("[tb] reset in self-refresh");
    end
  endcase

  maint_traffic = 0;
  disable fork;
  reset_with_first_access(w, r, 40'h90_0000);
  serve_first_access(w, r);
  maint_traffic = 1;
  fork
    background_traffic(1, 50, 40'h90_0000, 40'h8000);
  join_none
  repeat (4000) @(posedge clk);
  stop_traffic();
  disable fork;
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// Postponable refresh against queued row hits

// Best-effort reads keep hitting one open row of a bank with bank address 2, and nothing streams
// to that bank address in the first half. The postponable REFsb of bank address 2 must close the
// bank whatever its queued hits, so it issues within tRAS + tRP and a few cycles of the refresh
// before it in the round (or of the tick), and no RD or ACT reaches its banks between the PRE
// that closes the hit bank and the REF. In the second half a streaming read to another bank of
// that bank address is accepted 20 cycles before each tick, and the REFsb must wait for its RD
// when it is not forced.
function automatic int trace_time_after(int cmd, int rank, int ba, longint after);
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].t > after && u_ddr0.trace[i].cmd == cmd && u_ddr0.trace[i].cs[rank] &&
      (ba < 0 || u_ddr0.trace[i].bank % 4 == ba))
    return u_ddr0.trace[i].t;
  return -1;
endfunction

task automatic test_refresh_closes_hits();
  int refi = tim_value[6][15:0];
  int ticks = 16;
  longint idle_ref[4];
  longint first_tick;
  int hit_bank = 1 * 4 + 2;
  longint previous_ref = -1;
  int quick = 0;
  int waited_for_stream = 0;
  int worst = 0;
  sl_tb_burst streams[$];
  ref_cfg = ref_cfg_value(1, 4, 0);
  rh_cfg0 = 0;
  apply_reset();
  boot();

  // Idle round of rank 0 shows the tick
  for (int ba = 0; ba < 4; ba++) first_refresh(0, 0, ba, idle_ref[ba]);
  first_tick = idle_ref[0];
  for (int ba = 1; ba < 4; ba++) if (idle_ref[ba] < first_tick) first_tick = idle_ref[ba];

  maint_traffic = 1;
  fork
    row_hit_reader(4, 0, 0, 1, 2, 123, 8);
    row_hit_reader(5, 0, 0, 1, 2, 123, 8);
  join_none
  u_ddr0.trace.delete();
  u_ddr0.trace_on = 1;

  for (int n = 1; n <= ticks; n++) begin
    longint tick = first_tick + refi * n;
    longint round_start = tick;
    int ref_t;
    int last_pre = -1;
    sl_tb_burst stream;
    bit with_stream = n > ticks / 2;
    wait_until(tick - 20);
    if (with_stream) begin
      stream = new(0, 0, address_at(0, 0, 5, 2, 800 + n, n), 1, 5, 1, 0);
      stream.streaming = 1;
      submit(stream);
      streams.push_back(stream);
    end
    wait_until(tick + refi / 2);

    // The REFsb of bank address 2 of rank 0 in this interval, and the refresh before it
    ref_t = trace_time_after(`SL_CMD_REF, 0, 2, tick - 8);
    check(ref_t >= 0 && ref_t < tick + refi / 2, $sformatf(
          "no REFsb of rank 0 bank address 2 within half an interval of the tick at %0d", tick));
    if (ref_t < 0) continue;
    foreach (u_ddr0.trace[i])
    if (u_ddr0.trace[i].t >= tick - 8 && u_ddr0.trace[i].t < ref_t &&
        u_ddr0.trace[i].cmd == `SL_CMD_REF)
      round_start = u_ddr0.trace[i].t;
    foreach (u_ddr0.trace[i])
    if (u_ddr0.trace[i].t < ref_t && u_ddr0.trace[i].t > tick - 40 && u_ddr0.trace[i].cs[0] &&
        u_ddr0.trace[i].bank == hit_bank && u_ddr0.trace[i].cmd == `SL_CMD_PRE)
      last_pre = u_ddr0.trace[i].t;
    if (last_pre >= 0)
      foreach (u_ddr0.trace[i])
      if (u_ddr0.trace[i].t > last_pre && u_ddr0.trace[i].t < ref_t && u_ddr0.trace[i].cs[0] &&
          u_ddr0.trace[i].bank % 4 == 2)
        check(!(u_ddr0.trace[i].cmd inside {`SL_CMD_RD, `SL_CMD_ACT}), $sformatf(
              "command %0d to bank %0d at %0d, between the PRE at %0d and the REFsb at %0d",
              u_ddr0.trace[i].cmd,
              u_ddr0.trace[i].bank,
              u_ddr0.trace[i].t,
              last_pre,
              ref_t
              ));

    if (!with_stream) begin
      int wait_cycles = ref_t - round_start;
      $display("[tb] tick %0d: REFsb of bank address 2 at %0d, %0d cycles after %0d", tick, ref_t,
               wait_cycles, round_start);
      if (wait_cycles > worst) worst = wait_cycles;
      check(wait_cycles <= u_ddr0.t_ras + u_ddr0.t_rp + 10, $sformatf(
            "postponable REFsb at %0d, %0d cycles after %0d with only row hits queued",
            ref_t,
            wait_cycles,
            round_start
            ));
      if (last_pre >= 0) quick++;
    end else if (previous_ref < tick - refi - 8) begin
      // Without the REFsb of the interval before, the debit can be at the cap, and a forced
      // REFsb does not wait for streaming reads
      $display(
          "[tb] tick %0d: REFsb of bank address 2 at %0d, none in the interval before, so not checked against the streaming read",
          tick, ref_t);
    end else begin
      int stream_rd = -1;
      wait_done(stream);
      foreach (u_ddr0.trace[i])
      if (u_ddr0.trace[i].t > tick - 20 && u_ddr0.trace[i].cmd == `SL_CMD_RD &&
          u_ddr0.trace[i].fold == fold_of(
              stream.addr
          )) begin
        stream_rd = u_ddr0.trace[i].t;
        break;
      end
      $display("[tb] tick %0d: streaming read accepted at %0d, its RD at %0d, REFsb at %0d", tick,
               stream.t_accept, stream_rd, ref_t);
      check(stream_rd >= 0 && ref_t > stream_rd, $sformatf(
            "REFsb of bank address 2 at %0d ahead of the RD at %0d of a streaming read queued before the tick",
            ref_t,
            stream_rd
            ));
      if (stream_rd >= 0 && ref_t > stream_rd) waited_for_stream++;
    end

    previous_ref = ref_t;

    // The hits open their row again after the REFsb
    begin
      int act_t = trace_time_after(`SL_CMD_ACT, 0, 2, ref_t);
      check(act_t < 0 || act_t >= ref_t + u_ddr0.t_rfcsb, $sformatf(
            "ACT to bank address 2 at %0d, %0d cycles after its REFsb", act_t, act_t - ref_t));
    end
  end

  maint_traffic = 0;
  disable fork;
  u_ddr0.trace_on = 0;
  repeat (2) @(posedge clk);
  wait_idle();
  $display(
      "[tb] %0d REFsb closed the hit bank within tRAS + tRP + 10 (worst %0d cycles), %0d waited for a streaming RD",
      quick, worst, waited_for_stream);
  check(quick > 0, "no REFsb had to close the bank of the row hits");
  check(waited_for_stream > 0, "no REFsb waited for a streaming read");
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// REFab fit at the close of a frame window

// Smallest window that gets a REFab in an idle controller. The refresh unit decides in the edge
// cycle k + 1 and the REFab is on the DFI in cycle k + 7, so it ends at k + 7 + RFC1, which is the
// close k + LEN + 3 of a window of RFC1 + 4 cycles.
function automatic int refab_shortest_window();
  return u_ddr0.t_rfc1 + 4;
endfunction

// REFab of one subchannel in [from, to), as DFI cycles
function automatic void refabs_between(int sc, longint from, longint to, output longint found[$],
                                       output int ranks[$]);
  int size = sc ? u_ddr1.maint_log.size() : u_ddr0.maint_log.size();
  found.delete();
  ranks.delete();
  for (int i = 0; i < size; i++) begin
    longint t = sc ? u_ddr1.maint_log[i].t : u_ddr0.maint_log[i].t;
    int cmd = sc ? u_ddr1.maint_log[i].cmd : u_ddr0.maint_log[i].cmd;
    bit ab = sc ? u_ddr1.maint_log[i].ab : u_ddr0.maint_log[i].ab;
    if (cmd == `SL_CMD_REF && ab && t >= from && t < to) begin
      found.push_back(t);
      ranks.push_back(sc ? u_ddr1.maint_log[i].rank : u_ddr0.maint_log[i].rank);
    end
  end
endfunction

// One window per interval, each opened half an interval after the tick. Window lengths from
// shortest - 4 to shortest + 8 put the close on every cycle of the issue path of the first
// REFab, and of the second rank's REFab behind it. A REFab that misses by one cycle is not
// issued in that window or after it, and the rank goes on with REFsb rounds.
task automatic test_ref_fit_pullin();
  int refi = tim_value[6][15:0];
  int rfc1;
  int shortest;
  longint idle_ref[4];
  longint first_tick;
  int zero_spare = 0;
  int missed_by_one = 0;
  ref_cfg = ref_cfg_value(1, 4, 8);
  ref_window = 2000;
  rh_cfg0 = 0;
  apply_reset();
  boot();
  rfc1 = u_ddr0.t_rfc1;
  shortest = refab_shortest_window();
  for (int ba = 0; ba < 4; ba++) first_refresh(0, 0, ba, idle_ref[ba]);
  first_tick = idle_ref[0];
  for (int ba = 1; ba < 4; ba++) if (idle_ref[ba] < first_tick) first_tick = idle_ref[ba];
  $display("[tb] RFC1 %0d, shortest window for a REFab %0d cycles", rfc1, shortest);

  for (int n = 0; n <= 12; n++) begin
    int len = shortest - 4 + n;
    longint k;
    longint close;
    longint next_edge;
    csr_write(`SL_CSR_REF_WINDOW, len);
    wait_until(first_tick + refi * (n + 1) + refi / 2);
    frame_pulse();
    k = u_ddr0.frame_edges[$];
    close = k + len + 3;
    next_edge = first_tick + refi * (n + 2) + refi / 2;
    wait_until(next_edge - 20);
    for (int sc = 0; sc < 2; sc++) begin
      longint found[$];
      int ranks[$];
      string text = "";
      refabs_between(sc, k, next_edge - 20, found, ranks);
      foreach (found[i]) begin
        longint spare = close - (found[i] + rfc1);
        text = {text, $sformatf(" rank %0d at k+%0d (spare %0d)", ranks[i], found[i] - k, spare)};
        check(spare >= 0, $sformatf(
              "REFab of subchannel %0d rank %0d at %0d ends %0d cycles after the window of LEN %0d closes",
              sc,
              ranks[i],
              found[i],
              -spare,
              len
              ));
        if (spare == 0) zero_spare++;
      end
      $display("[tb] LEN %0d (RFC1%s%0d), edge %0d, close k+%0d, subchannel %0d:%s", len,
               len >= rfc1 ? "+" : "-", len >= rfc1 ? len - rfc1 : rfc1 - len, k, len + 3, sc,
               found.size() ? text : " no REFab");
      if (len < shortest)
        check(
            found.size() == 0, $sformatf(
            "REFab in a window of LEN %0d, shorter than the %0d cycles that fit one", len, shortest
            ));
      else check(found.size() > 0, $sformatf("no REFab in a window of LEN %0d", len));
      if (len == shortest) begin
        longint spare = found.size() ? close - (found[0] + rfc1) : -1;
        check(spare == 0, $sformatf(
              "first REFab in the shortest window (LEN %0d) has %0d cycles to spare, expected 0",
              len,
              spare
              ));
      end
      if (len == shortest - 1 && found.size() == 0) missed_by_one++;
    end
  end
  $display(
      "[tb] %0d REFab with zero cycles to spare, %0d subchannels without a REFab one cycle short",
      zero_spare, missed_by_one);
  check(zero_spare > 0, "no REFab fitted its window with zero cycles to spare");
  check(missed_by_one == 2, "a window one cycle short of a REFab still got one");
  report_maintenance();
endtask

// The forced refresh of the interval against a window whose close sweeps across it. With
// DEBIT_CAP 1 and PULLIN 0 the refresh of each tick is forced, and the idle controller puts it on
// the DFI in the cycle that the first REFsb round showed. Edges are placed so that the close
// lands from four cycles before to eight cycles after the end of a REFab issued there. A forced
// REFab that fits is made as a REFab, and one that misses by one cycle becomes the forced REFsb
// round of the rank.
task automatic test_ref_fit_forced();
  int refi = tim_value[6][15:0];
  int rfc1;
  int len = 300;
  longint idle_ref[4];
  longint first_tick;
  int zero_spare = 0;
  int rounds_instead = 0;
  ref_cfg = ref_cfg_value(1, 1, 0);
  ref_window = len;
  rh_cfg0 = 0;
  apply_reset();
  boot();
  rfc1 = u_ddr0.t_rfc1;
  for (int ba = 0; ba < 4; ba++) first_refresh(0, 0, ba, idle_ref[ba]);
  first_tick = idle_ref[0];
  for (int ba = 1; ba < 4; ba++) if (idle_ref[ba] < first_tick) first_tick = idle_ref[ba];

  for (int n = 0; n <= 12; n++) begin
    int end_offset = n - 4;
    longint tick = first_tick + refi * (n + 2);
    longint k;
    longint close;
    longint found[$];
    int ranks[$];
    int rounds = 0;
    string text = "";
    wait_until(tick + rfc1 + end_offset - len - 3 - 1);
    frame_pulse();
    k = u_ddr0.frame_edges[$];
    close = k + len + 3;
    wait_until(tick + refi / 2);
    refabs_between(0, tick - 8, tick + refi / 2, found, ranks);
    foreach (u_ddr0.maint_log[i])
    if (u_ddr0.maint_log[i].cmd == `SL_CMD_REF && !u_ddr0.maint_log[i].ab &&
        u_ddr0.maint_log[i].rank == 0 && u_ddr0.maint_log[i].t >= tick - 8 &&
        u_ddr0.maint_log[i].t < tick + refi / 2)
      rounds++;
    rounds /= 4;
    foreach (found[i]) begin
      longint spare = close - (found[i] + rfc1);
      text = {
        text,
        $sformatf(
            " rank %0d at tick%s%0d (spare %0d)",
            ranks[i],
            found[i] >= tick ? "+" : "-",
            found[i] >= tick ? found[i] - tick : tick - found[i],
            spare
        )
      };
      check(spare >= 0, $sformatf(
            "forced REFab of rank %0d at %0d ends %0d cycles after its window closes",
            ranks[i],
            found[i],
            -spare
            ));
      if (spare == 0) zero_spare++;
    end
    $display("[tb] tick %0d, window close at tick+RFC1%s%0d: %s, %0d REFsb rounds of rank 0", tick,
             end_offset >= 0 ? "+" : "-", end_offset >= 0 ? end_offset : -end_offset,
             found.size() ? text : "no REFab", rounds);
    if (end_offset < 0) begin
      check(found.size() == 0, $sformatf(
            "forced REFab although the window closes %0d cycles before a REFab at the tick ends",
            -end_offset
            ));
      check(rounds == 1, $sformatf(
            "%0d REFsb rounds of rank 0 in the interval, expected the forced round in place of the REFab",
            rounds
            ));
      if (found.size() == 0 && rounds == 1) rounds_instead++;
    end else if (end_offset == 0) begin
      check(found.size() > 0 && close - (found[0] + rfc1) == 0, $sformatf(
            "no forced REFab with zero cycles to spare in the window that closes as it ends"));
    end
  end
  $display(
      "[tb] %0d forced REFab with zero cycles to spare, %0d windows too short made a REFsb round",
      zero_spare, rounds_instead);
  check(rounds_instead == 4, "a window too short for the forced REFab did not get the REFsb round");
  report_maintenance();
endtask

// Single lines at random over 2^28 lines, keeping a number of them outstanding
task automatic random_line_traffic(int port, int write_pct, int max_outstanding);
  while (maint_traffic) begin
    bit [39:0] where = 40'($urandom_range((1 << 28) - 1, 0)) << `SL_LINE_OFS_W;
    while (maint_traffic && port_outstanding(port) >= max_outstanding) @(posedge clk);
    if (!maint_traffic) break;
    if ($urandom_range(99, 0) < write_pct) void'(write_burst(port, where, 1));
    else void'(read_burst(port, where, 1));
    @(posedge clk);
  end
endtask

// DEBIT_CAP 1 with no pull-in leaves the debit at 0 after every round, and RAA_IMT 6 under random
// traffic keeps RFMsb requests waiting as the rounds end. The refresh checker's a_refsb_for_rfm
// fails the test on a REFsb forced below the cap whose group did not have an RFMsb waiting and
// was not due soon in the cycle of the decision, such as one forced by the soon bit of a round
// just paid.
task automatic test_ref_rfm_round();
  int cycles = 30000;
  int refi = 700;
  int from0, from1;
  void'($value$plusargs("CYCLES=%d", cycles));
  tim_value[6][`SL_TIM6_REFI] = refi;
  ref_cfg = ref_cfg_value(1, 1, 0);
  rh_cfg0 = 32'h0000_0061;
  rh_cfg1 = 32'hFFFF_0000;
  apply_reset();
  boot();
  // MG_THRESH 0 turns the tracker off, and the device models' neighbour bound is the tracker's
  // guarantee, so it is not checked here
  u_ddr0.hammer_check_on = 0;
  u_ddr1.hammer_check_on = 0;
  from0 = u_ddr0.maint_log.size();
  from1 = u_ddr1.maint_log.size();
  maint_traffic = 1;
  for (int p = 0; p < 6; p++)
  fork
    automatic int port = p;
    random_line_traffic(port, 30, 6);
  join_none
  repeat (cycles) @(posedge clk);
  stop_traffic();
  disable fork;
  u_ddr0.hammer_check_on = 1;
  u_ddr1.hammer_check_on = 1;
  for (int sc = 0; sc < 2; sc++) begin
    int from = sc ? from1 : from0;
    for (int rank = 0; rank < 2; rank++)
    check(maint_count(sc, from, `SL_CMD_REF, 0, rank) >= 4 * (cycles / refi - 1), $sformatf(
          "subchannel %0d rank %0d: %0d REFsb in %0d cycles",
          sc,
          rank,
          maint_count(
              sc, from, `SL_CMD_REF, 0, rank
          ),
          cycles
          ));
    check(maint_count(sc, from, `SL_CMD_RFM) > 0, $sformatf("subchannel %0d: no RFM", sc));
  end
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// REFsb rounds against the debit, with RFMsb pending

// Timer steps of every rank as the device model counts them, by DFI cycle
longint timer_steps[2][2][$];

task automatic record_timer_steps();
  longint last[2][2] = '{'{0, 0}, '{0, 0}};
  forever begin
    @(negedge clk);
    for (int sc = 0; sc < 2; sc++)
    for (int rank = 0; rank < 2; rank++) begin
      longint elapsed = sc ? u_ddr1.refresh_time[rank] : u_ddr0.refresh_time[rank];
      int refi = u_ddr0.t_refi == 0 ? 1 : u_ddr0.t_refi;
      if (elapsed != last[sc][rank] && elapsed > 0 && elapsed % refi == 0)
        timer_steps[sc][rank].push_back((sc ? u_ddr1.cycle : u_ddr0.cycle) - 1);
      last[sc][rank] = elapsed;
    end
  end
endtask

// The debit of each rank replayed by the rules of the specification over the device model's log:
// a timer step adds 1, a REFab and the fourth REFsb of a round take 1 unless the debit is at
// -PULLIN. A REFsb that finds the debit at 0 or below is needless, unless it stands in for a
// pending RFMsb of its group (a count of its banks at RAA_IMT or more) with the next step at
// most window cycles away. Steps up to slack cycles after a command are taken as before it,
// because the device model's timer and the refresh unit's may differ by a cycle or two.
function automatic void check_refsb_debit(int sc, int window, int slack, inout int substitutes,
                                          inout int needless);
  int size = sc ? u_ddr1.maint_log.size() : u_ddr0.maint_log.size();
  int refi = u_ddr0.t_refi == 0 ? 1 : u_ddr0.t_refi;
  int debit_floor = -int'(ref_cfg[`SL_REF_CFG_PULLIN]);
  int imt = rh_cfg0[`SL_RH_CFG0_RAA_IMT];
  for (int rank = 0; rank < 2; rank++) begin
    int debit = 0;
    bit [3:0] round = 0;
    int k = 0;
    int refsb = 0;
    int rfmsb = 0;
    int own_substitutes = 0;
    int own_needless = 0;
    int after_rfm = 0;
    int earliest = 0;
    longint round_end = -1;
    longint rfm_time[4] = '{-1, -1, -1, -1};
    for (int i = 0; i < size; i++) begin
      int cmd = sc ? u_ddr1.maint_log[i].cmd : u_ddr0.maint_log[i].cmd;
      int r = sc ? u_ddr1.maint_log[i].rank : u_ddr0.maint_log[i].rank;
      bit ab = sc ? u_ddr1.maint_log[i].ab : u_ddr0.maint_log[i].ab;
      int ba = sc ? u_ddr1.maint_log[i].ba : u_ddr0.maint_log[i].ba;
      int count = sc ? u_ddr1.maint_log[i].count : u_ddr0.maint_log[i].count;
      longint t = sc ? u_ddr1.maint_log[i].t : u_ddr0.maint_log[i].t;
      longint next;
      if (r != rank || !(cmd inside {`SL_CMD_REF, `SL_CMD_RFM})) continue;
      while (k < timer_steps[sc][rank].size() && timer_steps[sc][rank][k] <= t + slack) begin
        if (debit < 15) debit++;
        k++;
      end
      if (cmd == `SL_CMD_RFM) begin
        rfmsb++;
        rfm_time[ba] = t;
        continue;
      end
      if (ab) begin
        if (debit > debit_floor) debit--;
        continue;
      end

      // REFsb
      refsb++;
      next = k < timer_steps[sc][rank].size() ? timer_steps[sc][rank][k] :
          (k > 0 ? timer_steps[sc][rank][k-1] : 0) + refi;
      if (debit <= 0) begin
        if (next - t <= window && count >= imt) begin
          own_substitutes++;
          if (next - t > earliest) earliest = next - t;
        end else begin
          own_needless++;
          if (rfm_time[ba] >= 0 && t - rfm_time[ba] <= u_ddr0.t_rfmsb + 8) after_rfm++;
          fail($sformatf(
               "subchannel %0d rank %0d: REFsb to bank address %0d in cycle %0d with the debit at %0d, %0d cycles after the last round ended and %0d before the next timer step (at most %0d in place of an RFMsb), highest activation count of its banks %0d (RAA_IMT %0d), last RFMsb of the group %s",
               sc,
               rank,
               ba,
               t,
               debit,
               t - round_end,
               next - t,
               window,
               count,
               imt,
               rfm_time[ba] < 0 ? "none" : $sformatf(
                   "%0d cycles before", t - rfm_time[ba]
               )
               ));
        end
      end
      check(!round[ba], $sformatf(
            "subchannel %0d rank %0d: second REFsb to bank address %0d in one round, cycle %0d",
            sc,
            rank,
            ba,
            t
            ));
      round[ba] = 1;
      if (&round) begin
        round = 0;
        round_end = t;
        if (debit > debit_floor) debit--;
      end
    end
    $display(
        "[tb] subchannel %0d rank %0d: %0d timer steps, %0d REFsb, %0d RFMsb, %0d REFsb in place of an RFMsb before a step (the earliest %0d cycles before), %0d needless REFsb (%0d of them right after an RFMsb of their group)",
        sc, rank, timer_steps[sc][rank].size(), refsb, rfmsb, own_substitutes, earliest,
        own_needless, after_rfm);
    substitutes += own_substitutes;
    needless += own_needless;
  end
endfunction

task automatic test_ref_debit_replay();
  int cycles = 30000;
  int substitutes = 0;
  int needless = 0;
  int rfmsb;
  int window;
  void'($value$plusargs("CYCLES=%d", cycles));
  tim_value[6] = 700;
  ref_cfg = 32'h13;
  rh_cfg0 = 32'h61;
  rh_cfg1 = 32'hFFFF_0000;
  apply_reset();

  // The tracker is off (MG_THRESH 0), so the device model's bound on neighbour activations,
  // which is the tracker's guarantee, does not apply
  u_ddr0.hammer_check_on = 0;
  u_ddr1.hammer_check_on = 0;
  fork
    record_timer_steps();
  join_none
  boot();

  maint_traffic = 1;
  for (int p = 0; p < 6; p++)
  fork
    automatic int port = p;
    random_line_traffic(port, 30, 6);
  join_none
  repeat (cycles) @(posedge clk);
  stop_traffic();

  // An RFMsb would end at most tRFMsb after the forced bound of Inside a frame (a REFab in
  // progress, two victim rows and the closing of the set, 207 cycles at reset values)
  window = 2 * 32 + u_ddr0.t_rp + 2 + 2 * (u_ddr0.t_wr + u_ddr0.t_rp + u_ddr0.t_rc + 2) +
      u_ddr0.t_wr + 2 * 8 + u_ddr0.t_rp + 2 + u_ddr0.t_rfmsb;
  for (int sc = 0; sc < 2; sc++) check_refsb_debit(sc, window, 4, substitutes, needless);
  rfmsb = u_ddr0.rfm_sb_count + u_ddr1.rfm_sb_count;
  $display("[tb] %0d RFMsb, %0d REFsb in place of an RFMsb, %0d needless REFsb", rfmsb,
           substitutes, needless);
  check(rfmsb > 0, "no RFMsb during the run");
  check(substitutes > 0, "no REFsb in place of an RFMsb during the run");
  for (int sc = 0; sc < 2; sc++)
    for (int rank = 0; rank < 2; rank++)
      check(timer_steps[sc][rank].size() >= cycles / 700 - 1, $sformatf(
            "subchannel %0d rank %0d: %0d timer steps in %0d cycles",
            sc,
            rank,
            timer_steps[sc][rank].size(),
            cycles
            ));
  report_maintenance();
  check_port_counters();
endtask

task automatic run_refresh_test(string name, output bit found);
  found = 1;
  case (name)
    "ref_cap_frame":
    fork
      test_ref_cap_frame(0);
    join
    "ref_cap_frame_streaming":
    fork
      test_ref_cap_frame(1);
    join
    "pick_ref_after_command":
    fork
      test_pick_refresh(PICK_REF_AFTER_COMMAND);
    join
    "pick_refresh_pre_beside_hit":
    fork
      test_pick_refresh(PICK_REFRESH_PRE_BESIDE_HIT);
    join
    "pick_refresh_holds_hits":
    fork
      test_pick_refresh(PICK_REFRESH_HOLDS_HITS);
    join
    "ref_window":
    fork
      test_ref_window();
    join
    "ref_fit_pullin":
    fork
      test_ref_fit_pullin();
    join
    "ref_fit_forced":
    fork
      test_ref_fit_forced();
    join
    "self_refresh":
    fork
      test_self_refresh();
    join
    "ref_sb_mode0":
    fork
      test_ref_sb_mode0();
    join
    "refresh_closes_hits":
    fork
      test_refresh_closes_hits();
    join
    "ref_reset_refab":
    fork
      test_ref_reset(RESET_IN_REFAB);
    join
    "ref_reset_round":
    fork
      test_ref_reset(RESET_IN_ROUND);
    join
    "ref_reset_self_refresh":
    fork
      test_ref_reset(RESET_IN_SELF_REFRESH);
    join
    "ref_rfm_round":
    fork
      test_ref_rfm_round();
    join
    "ref_debit_replay":
    fork
      test_ref_debit_replay();
    join
    default: found = 0;
  endcase
endtask
