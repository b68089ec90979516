// Aged reads against aged writes on one bank: PRE order, turns and the write bound

// Bank X of the pairs and bank Y of the drain writes, rank 0 of subchannel 0
localparam int pair_x_bg = 2;
localparam int pair_x_ba = 0;
localparam int pair_y_bg = 5;
localparam int pair_y_ba = 1;
localparam int pair_x = pair_x_bg * 4 + pair_x_ba;

// Queue entry of a line: port, map, grant and insert take 6 cycles, and a best-effort port
// waits at most one frame pattern of 8 slots for its grant while the other ports are quiet. A
// write has entered its queue by its B.
localparam int pair_entry_early = 6;
localparam int pair_entry_late = 14;

// A hold that acts from the third cycle of a condition lets a command picked in the first two
// through, and that command reaches the DFI up to three cycles later (two pick stages and the PHY
// register).
localparam int pair_picked = 5;

// Non-urgent streaming-class reads: a cap this far off is not reached in these tests
localparam int pair_stream_cap_off = 2000;

bit pair_readers_on = 0;
sl_tb_burst pair_reads[$];

function automatic bit [39:0] pair_at(int bg, int ba, int row, int col);
  return address_at(0, 0, bg, ba, row, col);
endfunction

// RAS below RCD, so that a PRE can close a row before the column command of the request that
// opened it: RC 10, RAS 4, RP 6, RCD 20
function automatic bit [31:0] pair_tim0();
  return {8'd10, 8'd4, 8'd6, 8'd20};
endfunction

task automatic pair_boot(bit [31:0] cfg0, int stream_cap, int be_cap, int wr_cap);
  bit [31:0] cfg1 = `SL_SCHED_CFG1_RESET;
  cfg1[`SL_SCHED_STREAM_CAP] = stream_cap;
  cfg1[`SL_SCHED_BE_CAP] = be_cap;

  // Refresh off and RFM thresholds out of reach, so that every PRE and ACT of X belongs to the
  // requests of the test
  ref_cfg[`SL_REF_CFG_EN] = 0;
  rh_cfg0[`SL_RH_CFG0_RAA_IMT] = 500;
  rh_cfg0[`SL_RH_CFG0_RAA_MMT] = 1000;
  apply_reset();
  boot_with_schedule(cfg0, wr_cap, cfg1);
  u_ddr0.trace.delete();
  u_ddr0.trace_on = 1;
endtask

task automatic pair_set_caps(int stream_cap, int be_cap);
  bit [31:0] cfg1 = `SL_SCHED_CFG1_RESET;
  cfg1[`SL_SCHED_STREAM_CAP] = stream_cap;
  cfg1[`SL_SCHED_BE_CAP] = be_cap;
  csr_write(`SL_CSR_SCHED_CFG1, cfg1);
endtask

// Commands of one kind to one bank of rank 0 in [first, last)
function automatic int pair_count(int from, int cmd, int bank, longint first, longint last);
  int n = 0;
  for (int i = from; i < u_ddr0.trace.size(); i++)
  if (u_ddr0.trace[i].cmd == cmd && u_ddr0.trace[i].cs[0] && u_ddr0.trace[i].bank == bank &&
      u_ddr0.trace[i].t >= first && u_ddr0.trace[i].t < last)
    n++;
  return n;
endfunction

// Cycle of the n-th WR (any bank) since a trace position, -1 before it
function automatic longint pair_nth_wr(int from, int n);
  int seen = 0;
  for (int i = from; i < u_ddr0.trace.size(); i++)
  if (u_ddr0.trace[i].cmd == `SL_CMD_WR) begin
    seen++;
    if (seen == n) return u_ddr0.trace[i].t;
  end
  return -1;
endfunction

// Last ACT of a row of X before a cycle, -1 without one
function automatic longint pair_last_act(int from, int row, longint limit);
  longint t = -1;
  for (int i = from; i < u_ddr0.trace.size() && u_ddr0.trace[i].t < limit; i++)
  if (u_ddr0.trace[i].cmd == `SL_CMD_ACT && u_ddr0.trace[i].cs[0] &&
      u_ddr0.trace[i].bank == pair_x && u_ddr0.trace[i].addr == row)
    t = u_ddr0.trace[i].t;
  return t;
endfunction

// Last PRE of X before a cycle, -1 without one
function automatic longint pair_last_pre(int from, longint limit);
  longint t = -1;
  for (int i = from; i < u_ddr0.trace.size() && u_ddr0.trace[i].t < limit; i++)
  if (u_ddr0.trace[i].cmd == `SL_CMD_PRE && u_ddr0.trace[i].cs[0] && u_ddr0.trace[i].bank == pair_x)
    t = u_ddr0.trace[i].t;
  return t;
endfunction

// ACTs of X in [first, last) to one row, or to every other row
function automatic int pair_acts(int from, int row, bit other_rows, longint first, longint last);
  int n = 0;
  for (int i = from; i < u_ddr0.trace.size(); i++)
  if (u_ddr0.trace[i].cmd == `SL_CMD_ACT && u_ddr0.trace[i].cs[0] &&
      u_ddr0.trace[i].bank == pair_x && (u_ddr0.trace[i].addr != row) == other_rows &&
      u_ddr0.trace[i].t >= first && u_ddr0.trace[i].t < last)
    n++;
  return n;
endfunction

task automatic pair_wait_nth_wr(int from, int n, int limit);
  for (int waited = 0; waited < limit && pair_nth_wr(from, n) < 0; waited++) @(posedge clk);
endtask

// Commands of bank X of rank 0 from a cycle on, for the report
function automatic string pair_bank_log(int from, longint origin, longint last);
  string text = "";
  for (int i = from; i < u_ddr0.trace.size(); i++) begin
    int t = u_ddr0.trace[i].t;
    if (!u_ddr0.trace[i].cs[0] || u_ddr0.trace[i].bank != pair_x) continue;
    if (t < origin || t > last) continue;
    case (u_ddr0.trace[i].cmd)
      `SL_CMD_ACT: text = {text, $sformatf(" ACT(row %0d)@%0d", u_ddr0.trace[i].addr, t - origin)};
      `SL_CMD_PRE: text = {text, $sformatf(" PRE@%0d", t - origin)};
      `SL_CMD_RD: text = {text, $sformatf(" RD(col %0d)@%0d", u_ddr0.trace[i].addr, t - origin)};
      `SL_CMD_WR: text = {text, $sformatf(" WR(col %0d)@%0d", u_ddr0.trace[i].addr, t - origin)};
      default: ;
    endcase
  end
  return text;
endfunction

// Every traced command of the round, with +PAIR_TRACE
function automatic void pair_dump(int from, longint origin);
  if (!$test$plusargs("PAIR_TRACE")) return;
  for (int i = from; i < u_ddr0.trace.size(); i++)
  $display(
      "[tb]   %0d: cmd %0d rank %0d bg %0d ba %0d addr %0d",
      u_ddr0.trace[i].t - origin,
      u_ddr0.trace[i].cmd,
      u_ddr0.trace[i].cs[1],
      u_ddr0.trace[i].bank / 4,
      u_ddr0.trace[i].bank % 4,
      u_ddr0.trace[i].addr
  );
endfunction

function automatic longint pair_max(longint a, longint b);
  return a > b ? a : b;
endfunction

function automatic string pair_rel(longint t, longint origin);
  return t < 0 ? "none" : $sformatf("%0d", t - origin);
endfunction

// Single-line reads of one row of rank 0, a number of them outstanding, over a range of columns
task automatic pair_reader(int port, int bg, int ba, int row, int first_col, int cols,
                           int outstanding, bit streaming);
  int n = 0;
  while (pair_readers_on) begin
    sl_tb_burst b;
    while (pair_readers_on && port_outstanding(port) >= outstanding) @(posedge clk);
    if (!pair_readers_on) break;
    b = new(port, 0, pair_at(bg, ba, row, first_col + n % cols), 1, 5, 1, 0);
    b.streaming = streaming;
    submit(b);
    pair_reads.push_back(b);
    n++;
  end
endtask

task automatic pair_stop_readers(int limit);
  bit idle = 0;
  pair_readers_on = 0;
  for (int waited = 0; waited < limit && !idle; waited++) begin
    @(posedge clk);
    idle = 1;
    for (int p = 0; p < 6; p++) if (!port_idle(p)) idle = 0;
  end
  check(idle, $sformatf("requests still outstanding %0d cycles after the readers stopped", limit));
endtask

// ---------------------------------------------------------------------------
// An aged best-effort read R to row A and an aged write W to row B of bank X, in both age orders,
// while a drain of writes to bank Y runs. Interface specification, Command choice: a PRE for a
// request past its age cap waits for the older requests that hit the open row (for W also older
// reads past their cap, for R during a drain older issuable writes), and no WR or ACT of a write
// younger than a read past its cap that needs the PRE goes to X from the third cycle of that
// need. With RAS below RCD the younger of the two always yields, so the bank does not take turns.
//
// Row A is open and a streaming-class read P of row A, whose STREAM_CAP is out of reach, is queued
// before both, so W cannot close A before it passes WR_CAP. WR_CAP is 48, and BE_CAP is swept
// over the rounds so that R passes its cap before W, while W opens B, and after W's WR.
// WR_MIN_BURST 12 and twenty writes to one row of Y at CCD_L_WR 16 keep the drain going past
// the older one's column command, and WR_LOW 0 keeps the watermark out of it.
//
// Each round is classed by the cycles in which R can pass its cap: before W can pass WR_CAP,
// between W's cap and its WR (W needs the PRE of X or has opened B), or after W's WR. A round
// whose cap range straddles one of these points is left unclassed. Every class must occur.
localparam int pair_order_wr_cap = 48;
localparam int pair_order_round_checks = 6;
localparam int pair_order_min_burst = 12;
localparam int pair_order_y_writes = 20;

task automatic test_pair_order(bit read_older);
  int caps_read_older[7] = '{56, 70, 78, 84, 90, 96, 110};
  int caps_write_older[7] = '{20, 32, 40, 46, 52, 58, 70};
  bit [31:0] cfg0 = `SL_SCHED_CFG0_RESET;
  int worst_acts = 0;
  int worst_older = 0;
  int worst_younger = 0;
  int classes[3] = '{0, 0, 0};
  string class_names[3] = '{"before W's cap", "between W's cap and its WR", "after W's WR"};

  case_checks = 0;
  cfg0[`SL_SCHED_WR_MIN_BURST] = pair_order_min_burst;
  cfg0[`SL_SCHED_WR_LOW] = 0;
  tim_value[0] = pair_tim0();
  tim_value[2][7:0] = 16;
  pair_boot(cfg0, pair_stream_cap_off, 400, pair_order_wr_cap);

  for (int round = 0; round < 7; round++) begin
    int be_cap = read_older ? caps_read_older[round] : caps_write_older[round];
    int row_a = 100 + 4 * round;
    int row_b = row_a + 1;
    int row_y = 300 + round;
    int from;
    longint start;
    longint r_aged_lo, r_aged_hi, w_aged_lo, w_aged_hi;
    longint t_rd, t_wr, t_old, t_young, t_rule, t_min, t_last;
    longint bound_old, bound_young;
    longint t_act_b;
    int acts;
    int row_switch;
    int class_of;
    int young_acts = 0;
    sl_tb_burst opener, pin, r, w, back;
    sl_tb_burst ys[$];

    pair_set_caps(pair_stream_cap_off, be_cap);

    // Row A open, then the drain of Y
    opener = read_burst(5, pair_at(pair_x_bg, pair_x_ba, row_a, 0), 1);
    wait_done(opener);
    from  = u_ddr0.trace.size();
    start = cycle;
    for (int i = 0; i < pair_order_y_writes; i++)
    ys.push_back(write_burst(4, pair_at(pair_y_bg, pair_y_ba, row_y, i), 1));
    pair_wait_nth_wr(from, 1, 2000);
    check(pair_nth_wr(from, 1) >= 0, $sformatf("round %0d: no drain of Y started", round));

    // P pins row A, then the pair in its age order
    pin = new(2, 0, pair_at(pair_x_bg, pair_x_ba, row_a, 1), 1, 5, 1, 0);
    submit(pin);
    wait_accepted(pin);
    repeat (pair_entry_late) @(posedge clk);
    if (read_older) begin
      r = read_burst(5, pair_at(pair_x_bg, pair_x_ba, row_a, 2), 1);
      wait_accepted(r);
      while (cycle < r.t_accept + 16) @(posedge clk);
      w = write_burst(0, pair_at(pair_x_bg, pair_x_ba, row_b, 3), 1);
      wait_accepted(w);
    end else begin
      w = write_burst(0, pair_at(pair_x_bg, pair_x_ba, row_b, 3), 1);
      wait_accepted(w);
      wait_done(w);
      while (cycle < w.t_accept + 16) @(posedge clk);
      r = read_burst(5, pair_at(pair_x_bg, pair_x_ba, row_a, 2), 1);
      wait_accepted(r);
    end
    wait_done(r);
    wait_done(w);
    wait_done(pin);
    foreach (ys[i]) wait_done(ys[i]);
    wait_dram_idle();

    // Age order by queue entry, and the cycles from which each is past its cap
    r_aged_lo = r.t_accept + pair_entry_early + be_cap + 1;
    r_aged_hi = r.t_accept + pair_entry_late + be_cap + 1;
    w_aged_lo = w.t_accept + pair_entry_early + pair_order_wr_cap + 1;
    w_aged_hi = w.t_done + pair_order_wr_cap + 1;
    if (read_older)
      case_check(r.t_accept + pair_entry_late < w.t_accept + pair_entry_early, $sformatf(
                 "round %0d: read AR %0d and write AW %0d too close to order their queue entries",
                 round,
                 r.t_accept,
                 w.t_accept
                 ));
    else
      case_check(w.t_done < r.t_accept + pair_entry_early, $sformatf(
                 "round %0d: write B %0d and read AR %0d too close to order their queue entries",
                 round,
                 w.t_done,
                 r.t_accept
                 ));

    t_rd = column_time(from, `SL_CMD_RD, fold_of(r.addr), 0);
    t_wr = column_time(from, `SL_CMD_WR, fold_of(w.addr), 0);
    t_old = read_older ? t_rd : t_wr;
    t_young = read_older ? t_wr : t_rd;
    // R needs the PRE of X once it is past its cap and W has opened B
    if (read_older) t_rule = pair_max(r_aged_hi, pair_last_act(from, row_b, t_wr)) + pair_picked;
    else t_rule = w_aged_hi + pair_picked;
    t_min = pair_nth_wr(from, pair_order_min_burst);
    t_last = pair_max(t_rd, t_wr);
    acts = pair_count(from, `SL_CMD_ACT, pair_x, start, t_last + 1);
    t_act_b = pair_last_act(from, row_b, t_wr);
    if (r_aged_hi < w_aged_lo) class_of = 0;
    else if (r_aged_lo > w_aged_hi && t_wr >= 0 && r_aged_hi < t_wr) class_of = 1;
    else if (t_wr >= 0 && r_aged_lo > t_wr) class_of = 2;
    else class_of = -1;
    if (class_of >= 0) classes[class_of]++;

    // With R older, an ACT of B (W's row) from the third cycle in which R needs the PRE or the ACT
    // of X to R's RD is one of a write younger than R
    if (read_older && t_rd >= 0)
      young_acts = pair_acts(from, row_b, 0, r_aged_hi + pair_picked, t_rd);

    // R's RD pays a row switch only when X opens a row other than A between its cap and its RD
    row_switch = t_rd >= 0 ? pair_acts(from, row_a, 1, r_aged_lo, t_rd) : 0;

    // Bounds from the configured timing. The drain ends once the aged read waits and the drain
    // has issued WR_MIN_BURST WRs (t_min, taken from the trace), and its RD then follows its own
    // row: a WR or RAS before its PRE, RP, RCD and WTR_L after the last WR, with three cycles of
    // pick. With R older, W's PRE follows R's RD and P's RD (CCD_L later, both hits of A) once the
    // next drain starts, after RTP and the two cycles of hits that the hold looks back on, then
    // RP, RCD and one WR of Y in the column slot. With W older, W closes A as it passes its cap
    // (RTP or RAS long past), then RP, RCD and one WR of Y; R's PRE follows W's WR by WR, or
    // the drain end, whichever is later.
    if (read_older) begin
      bound_old = pair_max(r_aged_hi, t_min) + 3 + u_ddr0.t_wtr_l;
      if (row_switch > 0)
        bound_old += pair_max(u_ddr0.t_ras, u_ddr0.t_wr) + u_ddr0.t_rp + u_ddr0.t_rcd;
      bound_young = t_rd + 3 + u_ddr0.t_ccd_l + 3 + 2 + u_ddr0.t_rtp + u_ddr0.t_rp + u_ddr0.t_rcd
          + 2;
    end else begin
      bound_old = w_aged_hi + 3 + 2 + pair_max(u_ddr0.t_rtp, u_ddr0.t_ras) + u_ddr0.t_rp +
          u_ddr0.t_rcd + 2;
      bound_young = pair_max(pair_max(t_wr + u_ddr0.t_wr, t_min + 1), r_aged_hi + 3) + 3 +
          u_ddr0.t_rp + u_ddr0.t_rcd + u_ddr0.t_wtr_l + 3;
    end

    $display(
        "[tb] round %0d, %s older, BE_CAP %0d WR_CAP %0d: read AR %0d, write AW %0d B %0d (cycles from %0d); read past its cap from %0d-%0d, write from %0d-%0d; WR %0d of the drain at %s; bank X:%s",
        round, read_older ? "read" : "write", be_cap, pair_order_wr_cap, r.t_accept - start,
        w.t_accept - start, w.t_done - start, start, r_aged_lo - start, r_aged_hi - start,
        w_aged_lo - start, w_aged_hi - start, pair_order_min_burst, pair_rel(t_min, start),
        pair_bank_log(from, start, t_last));
    $display(
        "[tb] round %0d: read RD %s (bound %0d), write WR %s (bound %0d), %0d ACTs on X before both, %0d of another row than A from R's cap, ACT of B %s, older column %0d cycles after its cap, younger %0d; R past its cap %s",
        round, pair_rel(t_rd, start), (read_older ? bound_old : bound_young) - start, pair_rel(
        t_wr, start), (read_older ? bound_young : bound_old) - start, acts, row_switch, pair_rel(
        t_act_b, start), t_old - (read_older ? r_aged_lo : w_aged_lo),
        t_young - (read_older ? w_aged_lo : r_aged_lo),
        class_of < 0 ? "across a class boundary" : class_names[class_of]);
    pair_dump(from, start);
    if (acts > worst_acts) worst_acts = acts;
    if (t_old - (read_older ? r_aged_lo : w_aged_lo) > worst_older)
      worst_older = t_old - (read_older ? r_aged_lo : w_aged_lo);
    if (t_young - (read_older ? w_aged_lo : r_aged_lo) > worst_younger)
      worst_younger = t_young - (read_older ? w_aged_lo : r_aged_lo);

    case_check(t_rd >= 0 && t_wr >= 0, $sformatf(
               "round %0d: read RD %0d, write WR %0d, one missing", round, t_rd, t_wr));

    // The older goes first, unless the younger's column command was picked before the older's
    // holds applied. With R older, no WR of W goes to X from the third cycle in which R needs
    // the PRE. With W older, R's PRE waits while W hits the open row during the drain, and the
    // drain keeps R's RD back while A is still open.
    case_check(t_old < t_young || t_young <= t_rule, $sformatf(
               "round %0d: the younger %s's column command at %0d came before the older's at %0d, after the older's holds applied at %0d",
               round,
               read_older ? "write" : "read",
               t_young - start,
               t_old - start,
               t_rule - start
               ));

    // X opens a row at most three times: the younger once before the older is past its cap or by
    // a pick made before, the older once, and the younger again after the older's column
    // command. Each turn of the two would add another PRE and ACT.
    case_check(acts <= 3, $sformatf(
               "round %0d: %0d ACTs on X before both column commands, at most 3 expected:%s",
               round,
               acts,
               pair_bank_log(
                   from, start, t_last
               )
               ));
    case_check(
        t_old <= bound_old, $sformatf(
        "round %0d: older column command at %0d, bound %0d", round, t_old - start, bound_old - start
        ));
    case_check(t_young <= bound_young, $sformatf(
               "round %0d: younger column command at %0d, bound %0d",
               round,
               t_young - start,
               bound_young - start
               ));

    if (read_older)
      case_check(young_acts == 0, $sformatf(
                 "round %0d: %0d ACTs of row B on X from %0d, the third cycle in which R needs the PRE or ACT, to R's RD at %0d",
                 round,
                 young_acts,
                 r_aged_hi + pair_picked - start,
                 t_rd - start
                 ));

    // Data: R, P and a read back of W
    check_line_read(r, 0, 0, "aged read");
    check_line_read(pin, 0, 0, "row A pin");
    back = read_burst(5, w.addr, 1);
    wait_done(back);
    check_line_read(back, merged_line(0, w), 0, "read back of the aged write");
  end
  $display(
      "[tb] %s older: at most %0d ACTs on X per pair, older column at most %0d and younger at most %0d cycles after their caps",
      read_older ? "read" : "write", worst_acts, worst_older, worst_younger);
  $display("[tb] rounds with R past its cap %s %0d, %s %0d, %s %0d", class_names[0], classes[0],
           class_names[1], classes[1], class_names[2], classes[2]);
  foreach (classes[k])
    case_check(classes[k] > 0, $sformatf("no round with R past its cap %s", class_names[k]));
  case_report(7 * (pair_order_round_checks + read_older) + 3);
  check_bus_spacing();
endtask

// ---------------------------------------------------------------------------
// An aged write W to row B of X, older than a steady stream of best-effort reads to row A that
// each pass BE_CAP 16. Interface specification, Command choice: younger hits do not hold the PRE
// of a write past WR_CAP, and while writes are past WR_CAP a WR issues at least once in every
// WR_CAP cycles plus one drain start. No drain ran before W and no urgent read waits, so the
// drain starts as W passes its cap and other reads wait in it.
//
// Streaming-class reads of row A (ports 0 and 2, STREAM_CAP out of reach) are queued before W, so
// W cannot close A before its cap, and hold nothing once it is past. CCD_L 8 gives X an RD every
// 8 cycles, so the 32 reads that the four ports keep outstanding wait well past BE_CAP.
localparam int pair_young_wr_cap = 64;
localparam int pair_young_be_cap = 16;

localparam int pair_young_round_checks = 5;

task automatic test_pair_young_reads();
  int worst = 0;
  watchdog_limit = 60000;
  case_checks = 0;
  tim_value[0] = pair_tim0();
  tim_value[1] = starve_tim1(8, 2);
  pair_boot(`SL_SCHED_CFG0_RESET, pair_stream_cap_off, pair_young_be_cap, pair_young_wr_cap);

  for (int round = 0; round < 3; round++) begin
    int row_a = 200 + 2 * round;
    int row_b = row_a + 1;
    int from;
    int aged_reads = 0;
    int x_rds;
    longint start, w_aged_lo, w_aged_hi, t_pre, t_act, t_wr, drain_start_allowance;
    longint bound_drain;
    sl_tb_burst opener, w, back;

    opener = read_burst(5, pair_at(pair_x_bg, pair_x_ba, row_a, 0), 1);
    wait_done(opener);
    pair_reads.delete();
    from = u_ddr0.trace.size();
    start = cycle;
    pair_readers_on = 1;
    fork
      pair_reader(0, pair_x_bg, pair_x_ba, row_a, 0, 32, 8, 0);
      pair_reader(2, pair_x_bg, pair_x_ba, row_a, 32, 32, 8, 0);
    join_none
    repeat (60) @(posedge clk);
    w = write_burst(1, pair_at(pair_x_bg, pair_x_ba, row_b, 5), 1);
    wait_done(w);
    fork
      pair_reader(4, pair_x_bg, pair_x_ba, row_a, 64, 32, 8, 0);
      pair_reader(5, pair_x_bg, pair_x_ba, row_a, 96, 32, 8, 0);
    join_none
    wait_columns(from, `SL_CMD_WR, fold_of(w.addr), 1, 4 * pair_young_wr_cap + 400);
    repeat (200) @(posedge clk);
    pair_stop_readers(3000);

    w_aged_lo = w.t_accept + pair_entry_early + pair_young_wr_cap + 1;
    w_aged_hi = w.t_done + pair_young_wr_cap + 1;
    t_wr = column_time(from, `SL_CMD_WR, fold_of(w.addr), 0);
    t_act = t_wr < 0 ? -1 : pair_last_act(from, row_b, t_wr);
    t_pre = t_act < 0 ? -1 : pair_last_pre(from, t_act);
    x_rds = pair_count(from, `SL_CMD_RD, pair_x, w_aged_hi + pair_picked, t_wr < 0 ? cycle : t_wr);
    foreach (pair_reads[i])
    if (pair_reads[i].port >= 4 && pair_reads[i].latency > 27 + pair_young_be_cap &&
        (t_wr < 0 || pair_reads[i].t_accept < t_wr))
      aged_reads++;

    // One drain start: the drain registers its start (3 cycles), an RD picked before it issues
    // (2), W's PRE waits RTP after that RD and two more cycles for the hits that the hold looks
    // back on, then RP and RCD, and RTW after the RD is shorter than that
    drain_start_allowance = 3 + 2 +
        pair_max(u_ddr0.t_rtp + 2 + u_ddr0.t_rp + u_ddr0.t_rcd, u_ddr0.t_rtw) + 2;
    bound_drain = w_aged_hi + drain_start_allowance;
    if (t_wr >= 0 && t_wr - w_aged_lo > worst) worst = t_wr - w_aged_lo;

    $display(
        "[tb] round %0d: write AW %0d B %0d (cycles from %0d), past WR_CAP from %0d-%0d, PRE of X %s, ACT of row %0d %s, WR %s (drain bound %0d); %0d RDs to X between %0d and the WR; %0d best-effort reads past BE_CAP before the WR, %0d reads in all",
        round, w.t_accept - start, w.t_done - start, start, w_aged_lo - start, w_aged_hi - start,
        pair_rel(t_pre, start), row_b, pair_rel(t_act, start), pair_rel(t_wr, start),
        bound_drain - start, x_rds, w_aged_hi + pair_picked - start, aged_reads, pair_reads.size());

    case_check(t_wr >= 0, $sformatf(
               "round %0d: the aged write got no WR while the reads went on", round));
    case_check(t_pre >= w_aged_lo, $sformatf(
               "round %0d: the PRE that closed A for W at %0d came before W could pass WR_CAP at %0d",
               round,
               t_pre - start,
               w_aged_lo - start
               ));
    case_check(t_wr >= 0 && t_wr <= bound_drain, $sformatf(
               "round %0d: WR at %0d, the drain that W starts at %0d at the latest gives %0d",
               round,
               t_wr - start,
               w_aged_hi - start,
               bound_drain - start
               ));
    case_check(x_rds == 0, $sformatf(
               "round %0d: %0d RDs to X inside W's drain, between %0d and its WR at %0d",
               round,
               x_rds,
               w_aged_hi + pair_picked - start,
               t_wr - start
               ));
    case_check(aged_reads >= 4, $sformatf(
               "round %0d: only %0d best-effort reads past BE_CAP before the WR, the stream did not age",
               round,
               aged_reads
               ));
    back = read_burst(5, w.addr, 1);
    wait_done(back);
    check_line_read(back, merged_line(0, w), 0, "read back of the aged write");
    wait_dram_idle();
  end
  $display("[tb] aged write under younger reads: WR at most %0d cycles after WR_CAP", worst);
  case_report(3 * pair_young_round_checks);
  check_bus_spacing();
endtask

// ---------------------------------------------------------------------------
// Write bound under an urgent stream. Streaming ports 0 to 3 keep four reads each outstanding on
// row 5 of X at STREAM_CAP 4 and CCD_L 4, so urgent reads wait on X without a break, and a
// best-effort read R to row 9 of X waits past BE_CAP (it has no bound while they do). Writes to
// Y, one every 150 cycles, pass WR_CAP 100. Interface specification, Command choice: while
// writes are past WR_CAP, a WR issues at least once in every WR_CAP cycles plus one drain start,
// because a write starved for WR_CAP more cycles starts a drain whatever the urgent reads and
// that drain ends on an urgent read only once it has issued a WR.
//
// One drain start under urgent reads: the starved state and the drain start are registered (3
// cycles), an RD picked before issues (2), the WR waits RTW after that RD, the row of Y may need
// RP and RCD (the first write of the row), and one more RD holds the column slot (2). The
// streaming reads left over from the previous drain, which also keep a drain from starting, are
// 16 at most and have issued (one RD per CCD_L) long before the write starves.
//
// Streaming latency: the streams queue 16 reads on one bank at one RD per CCD_L (64 cycles), the
// port, slot and entry take 13, a starved write adds at most RTW + RP + RCD + WTR_L (32), and the
// RD to the first R beat takes 20, so every streaming read stays within the 192 cycles of the
// requirement.
localparam int pair_bound_wr_cap = 100;
localparam int pair_bound_be_cap = 32;
localparam int pair_bound_writes = 16;

task automatic test_pair_write_bound();
  int from;
  longint start, stop, t_r_rd;
  longint allowance, worst_gap, gap_bound;
  int over = 0;
  int stream_worst = 0;
  int streams = 0;
  int overlap = 0;
  int late = 0;
  longint wr_times[$];
  sl_tb_burst r;
  sl_tb_burst writes[$];

  watchdog_limit = 60000;
  case_checks = 0;
  tim_value[1] = starve_tim1(4, 2);
  pair_boot(`SL_SCHED_CFG0_RESET, 4, pair_bound_be_cap, pair_bound_wr_cap);
  pair_reads.delete();
  from = u_ddr0.trace.size();
  start = cycle;
  pair_readers_on = 1;
  fork
    pair_reader(0, pair_x_bg, pair_x_ba, 5, 0, 32, 4, 1);
    pair_reader(1, pair_x_bg, pair_x_ba, 5, 32, 32, 4, 1);
    pair_reader(2, pair_x_bg, pair_x_ba, 5, 64, 32, 4, 1);
    pair_reader(3, pair_x_bg, pair_x_ba, 5, 96, 32, 4, 1);
  join_none
  repeat (300) @(posedge clk);
  r = read_burst(5, pair_at(pair_x_bg, pair_x_ba, 9, 7), 1);
  for (int i = 0; i < pair_bound_writes; i++) begin
    writes.push_back(write_burst(4, pair_at(pair_y_bg, pair_y_ba, 300, i), 1));
    repeat (150) @(posedge clk);
  end
  foreach (writes[i])
    wait_columns(from, `SL_CMD_WR, fold_of(writes[i].addr), 1, 4 * pair_bound_wr_cap + 400);
  stop = cycle;
  pair_stop_readers(4000);
  wait_done(r);
  wait_dram_idle();

  // Gaps between WRs while a write is past WR_CAP, from the latest cycle it can have passed it
  // to its own WR. The case needs writes whose WR comes after that cycle, and some of them past
  // WR_CAP while R waits.
  allowance = 3 + 2 + u_ddr0.t_rtw + u_ddr0.t_rp + u_ddr0.t_rcd + 2;
  gap_bound = pair_bound_wr_cap + allowance;
  for (int i = from; i < u_ddr0.trace.size(); i++)
    if (u_ddr0.trace[i].cmd == `SL_CMD_WR) wr_times.push_back(u_ddr0.trace[i].t);
  t_r_rd = column_time(from, `SL_CMD_RD, fold_of(r.addr), 0);
  worst_gap = 0;
  foreach (writes[i]) begin
    longint aged = writes[i].t_done + pair_bound_wr_cap + 1;
    longint own = column_time(from, `SL_CMD_WR, fold_of(writes[i].addr), 0);
    longint last = aged;
    case_check(own >= 0, $sformatf(
               "write %0d (AW %0d) got no WR while the streams went on", i, writes[i].t_accept));
    if (own < 0 || own <= aged) continue;
    late++;
    if ((t_r_rd < 0 || t_r_rd > aged) && own > r.t_accept) overlap++;
    foreach (wr_times[k]) begin
      if (last >= own) break;
      if (wr_times[k] <= last) continue;
      if (wr_times[k] - last > worst_gap) worst_gap = wr_times[k] - last;
      case_check(wr_times[k] - last <= gap_bound, $sformatf(
                 "write %0d (AW %0d, past WR_CAP from %0d at the latest, WR at %0d): no WR from %0d to %0d, bound %0d cycles",
                 i,
                 writes[i].t_accept,
                 aged,
                 own,
                 last,
                 wr_times[k],
                 gap_bound
                 ));
      last = wr_times[k];
    end
  end

  foreach (pair_reads[i]) begin
    if (!pair_reads[i].done) continue;
    streams++;
    if (pair_reads[i].latency > stream_worst) stream_worst = pair_reads[i].latency;
    if (pair_reads[i].latency > 192) begin
      over++;
      if (over <= 5)
        fail($sformatf(
             "%s took %0d cycles from AR to its first R beat, limit 192",
             pair_reads[i].describe(),
             pair_reads[i].latency
             ));
    end
  end

  $display(
      "[tb] write bound: %0d writes, %0d WRs from cycle %0d, largest gap while a write was past WR_CAP %0d cycles (bound %0d = WR_CAP %0d + drain start %0d); best-effort read AR %0d, RD %0d (%0d cycles after its AR), streams stopped at %0d; %0d writes with their WR after the latest cycle of WR_CAP, %0d of them past it while the read waited",
      writes.size(), wr_times.size(), start, worst_gap, gap_bound, pair_bound_wr_cap, allowance,
      r.t_accept, t_r_rd, t_r_rd - r.t_accept, stop, late, overlap);
  $display("[tb] streams: %0d reads answered, worst latency %0d cycles, %0d over 192", streams,
           stream_worst, over);
  case_check(streams == pair_reads.size(), $sformatf(
             "%0d of %0d streaming reads answered", streams, pair_reads.size()));
  case_check(late > 0, "no write got its WR after the latest cycle in which it passed WR_CAP");
  case_check(overlap > 0, "no write was past WR_CAP while the best-effort read waited");
  case_report(pair_bound_writes + late + 3);
  check_line_read(r, 0, 0, "best-effort read under the streams");
  check_bus_spacing();
endtask

// ---------------------------------------------------------------------------
// A read R past BE_CAP to row A of X during a drain whose older writes hit the open row B.
// Interface specification, Command choice: during a drain a read past its age cap waits while an
// older issuable write hits the open row, and from the third cycle in which it needs the PRE of X
// no WR and no ACT of a younger write goes to X. Younger hits do not hold the PRE.
//
// Eight writes to row B come before R and eight after it, at CCD_L_WR 16 so that the older ones
// are still being written when R passes BE_CAP 40. WR_MIN_BURST 32 and WR_LOW 0 keep the drain
// going, and WR_CAP 1000 keeps every write below its cap.
localparam int pair_hold_be_cap = 40;
localparam int pair_hold_round_checks = 8;

task automatic test_pair_older_write_holds();
  bit [31:0] cfg0 = `SL_SCHED_CFG0_RESET;
  int worst_wait = 0;
  case_checks = 0;
  cfg0[`SL_SCHED_WR_MIN_BURST] = 32;
  cfg0[`SL_SCHED_WR_LOW] = 0;
  tim_value[2][7:0] = 16;
  pair_boot(cfg0, 15, pair_hold_be_cap, 1000);

  for (int round = 0; round < 3; round++) begin
    int row_b = 400 + 2 * round;
    int row_a = row_b + 1;
    int from;
    int young_before = 0;
    int young_held = 0;
    int young_acts = 0;
    longint start, r_aged_lo, r_aged_hi, t_rule, t_pre, t_act, t_rd, last_old, first_young;
    longint bound_pre, bound_rd;
    sl_tb_burst r;
    sl_tb_burst older  [$];
    sl_tb_burst younger[$];

    from  = u_ddr0.trace.size();
    start = cycle;
    for (int i = 0; i < 8; i++)
    older.push_back(write_burst(4, pair_at(pair_x_bg, pair_x_ba, row_b, i), 1));
    pair_wait_nth_wr(from, 1, 2000);
    r = read_burst(5, pair_at(pair_x_bg, pair_x_ba, row_a, 0), 1);
    wait_accepted(r);
    while (cycle < r.t_accept + pair_entry_late) @(posedge clk);
    for (int i = 0; i < 8; i++) begin
      younger.push_back(write_burst(1, pair_at(pair_x_bg, pair_x_ba, row_b, 64 + i), 1));
      repeat (8) @(posedge clk);
    end
    wait_done(r);
    foreach (older[i]) wait_done(older[i]);
    foreach (younger[i]) wait_done(younger[i]);
    wait_dram_idle();

    r_aged_lo = r.t_accept + pair_entry_early + pair_hold_be_cap + 1;
    r_aged_hi = r.t_accept + pair_entry_late + pair_hold_be_cap + 1;
    t_rule = r_aged_hi + pair_picked;
    t_pre = row_command_at(from, `SL_CMD_PRE, 0, pair_x, -1, pair_nth_wr(from, 1));
    t_act = row_command_at(from, `SL_CMD_ACT, 0, pair_x, row_a, start);
    t_rd = column_time(from, `SL_CMD_RD, fold_of(r.addr), 0);
    last_old = -1;
    foreach (older[i])
    last_old = pair_max(last_old, column_time(from, `SL_CMD_WR, fold_of(older[i].addr), 0));
    first_young = -1;
    foreach (younger[i]) begin
      longint t = column_time(from, `SL_CMD_WR, fold_of(younger[i].addr), 0);
      if (t >= 0 && (first_young < 0 || t < first_young)) first_young = t;
      if (t >= 0 && t < t_rule) young_before++;
      if (t >= t_rule && (t_pre < 0 || t < t_pre)) young_held++;
    end

    // ACTs of B from the holds to R's RD, each to be followed by an older WR before X closes
    for (int i = from; i < u_ddr0.trace.size(); i++) begin
      bit served = 0;
      if (u_ddr0.trace[i].t < t_rule || t_rd >= 0 && u_ddr0.trace[i].t >= t_rd) continue;
      if (u_ddr0.trace[i].cmd != `SL_CMD_ACT || !u_ddr0.trace[i].cs[0]) continue;
      if (u_ddr0.trace[i].bank != pair_x || u_ddr0.trace[i].addr != row_b) continue;
      for (int j = i + 1; j < u_ddr0.trace.size() && !served; j++) begin
        if (!u_ddr0.trace[j].cs[0] || u_ddr0.trace[j].bank != pair_x) continue;
        if (u_ddr0.trace[j].cmd == `SL_CMD_PRE) break;
        if (u_ddr0.trace[j].cmd != `SL_CMD_WR) continue;
        foreach (older[k]) if (u_ddr0.trace[j].fold == fold_of(older[k].addr)) served = 1;
      end
      if (!served) young_acts++;
    end

    // R's PRE follows the last older WR by WR (two more cycles for the hits that the hold looks
    // back on, three of pick), and its RD follows by RP and RCD once the drain, left with younger
    // writes that miss the open row below their cap, has ended (WTR_L after the last WR, three
    // cycles to see the end and three of pick)
    bound_pre = pair_max(t_rule, last_old + u_ddr0.t_wr) + 2 + 3;
    bound_rd = (t_pre < 0 ? bound_pre : t_pre) + u_ddr0.t_rp + u_ddr0.t_rcd + u_ddr0.t_wtr_l + 3 +
        3;
    if (t_pre >= 0 && t_pre - r_aged_lo > worst_wait) worst_wait = t_pre - r_aged_lo;

    $display(
        "[tb] round %0d: read AR %0d (cycles from %0d), past BE_CAP from %0d-%0d, holds from %0d; last older WR %s, R's PRE %s (bound %0d), ACT %s, RD %s (bound %0d); younger WRs: first %s, %0d before the holds, %0d between them and the PRE; bank X:%s",
        round, r.t_accept - start, start, r_aged_lo - start, r_aged_hi - start, t_rule - start,
        pair_rel(last_old, start), pair_rel(t_pre, start), bound_pre - start, pair_rel(t_act, start
        ), pair_rel(t_rd, start), bound_rd - start, pair_rel(first_young, start), young_before,
        young_held, pair_bank_log(from, start, t_rd));

    case_check(t_pre >= 0 && t_act > t_pre && t_rd > t_act, $sformatf(
               "round %0d: X did not take R's PRE, ACT and RD in order (%0d, %0d, %0d)",
               round,
               t_pre,
               t_act,
               t_rd
               ));
    case_check(last_old >= 0 && t_pre > last_old, $sformatf(
               "round %0d: R's PRE at %0d ahead of the last older write's WR at %0d",
               round,
               t_pre - start,
               last_old - start
               ));
    case_check(young_held == 0, $sformatf(
               "round %0d: %0d WRs of writes younger than R to X between %0d and R's PRE at %0d",
               round,
               young_held,
               t_rule - start,
               t_pre - start
               ));
    case_check(t_pre >= 0 && t_pre <= bound_pre, $sformatf(
               "round %0d: R's PRE at %0d, bound %0d", round, t_pre - start, bound_pre - start));
    case_check(t_rd >= 0 && t_rd <= bound_rd, $sformatf(
               "round %0d: R's RD at %0d, bound %0d", round, t_rd - start, bound_rd - start));
    case_check(t_pre >= r_aged_lo, $sformatf(
               "round %0d: R's PRE at %0d came before R could pass BE_CAP at %0d",
               round,
               t_pre - start,
               r_aged_lo - start
               ));
    case_check(last_old > r_aged_hi, $sformatf(
               "round %0d: the last older WR at %0d came before R was past BE_CAP at %0d at the latest",
               round,
               last_old - start,
               r_aged_hi - start
               ));
    case_check(young_acts == 0, $sformatf(
               "round %0d: %0d ACTs of B on X from %0d to R's RD at %0d were followed by no older WR",
               round,
               young_acts,
               t_rule - start,
               t_rd - start
               ));
    check_line_read(r, 0, 0, "aged read");
  end
  $display("[tb] aged read behind older writes: PRE at most %0d cycles after BE_CAP", worst_wait);
  case_report(3 * pair_hold_round_checks);
  check_bus_spacing();
endtask

task automatic run_pair_order_test(string name, output bit found);
  found = 1;
  case (name)
    "pair_order_read_older":
    fork
      test_pair_order(1);
    join
    "pair_order_write_older":
    fork
      test_pair_order(0);
    join
    "pair_order_young_reads":
    fork
      test_pair_young_reads();
    join
    "pair_order_write_bound":
    fork
      test_pair_write_bound();
    join
    "pair_order_older_write_holds":
    fork
      test_pair_older_write_holds();
    join
    default: found = 0;
  endcase
endtask
