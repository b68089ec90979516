// Unit testbench for sl_ref: a debit and window model from the specification and a scheduler stand-in
`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_ref;

  localparam int NR = `SL_NUM_RANKS;
  localparam int NBA = 4;
  localparam int WATCHDOG = 2000000;
  localparam int NEVER = -1000000;
  // Look-ahead of ref_soon beyond tRFMsb, as the architecture gives it
  localparam int SOON_LEAD = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // DUT
  logic ctrl_enable, ctrl_sr_req, frame_sync;
  logic ref_valid, ref_ab, ref_force, ref_done;
  logic [`SL_DFI_CMD_W-1:0] ref_cmd;
  logic [`SL_RANK_W-1:0] ref_rank;
  logic [`SL_BA_W-1:0] ref_ba;
  logic [`SL_NUM_SB-1:0] rfm_pend, ref_soon;
  logic [31:0] ref_cfg, ref_window, tim4, tim5, tim6, map_cfg;
  logic sr_active;
  logic [NR-1:0] quiesce_hold = '0;
  logic [NR-1:0] ref_hold = '0;
  logic [NR*`SL_REF_ROOM_W-1:0] ref_room;
  logic [`SL_REF_LEFT_W-1:0] win_left;

  sl_ref dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_enable   (ctrl_enable),
      .ctrl_sr_req   (ctrl_sr_req),
      .frame_sync    (frame_sync),
      .m_ref_valid   (ref_valid),
      .m_ref_cmd     (ref_cmd),
      .m_ref_ab      (ref_ab),
      .m_ref_rank    (ref_rank),
      .m_ref_ba      (ref_ba),
      .m_ref_force   (ref_force),
      .m_ref_done    (ref_done),
      .rfm_pend      (rfm_pend),
      .ref_soon      (ref_soon),
      .quiesce_hold  (quiesce_hold),
      .ref_hold      (ref_hold),
      .m_ref_room    (ref_room),
      .m_win_left    (win_left),
      .cfg_ref_cfg   (ref_cfg),
      .cfg_ref_window(ref_window),
      .cfg_tim4      (tim4),
      .cfg_tim5      (tim5),
      .cfg_tim6      (tim6),
      .cfg_map_cfg   (map_cfg),
      .sr_active     (sr_active)
  );

  // Settings of the current phase
  int refi, rfc1, txs, rfmsb, win_len, cap, pullin;
  bit ref_en, sb_mode, rank1_used;

  // Scheduler stand-in knobs: per-cycle chance of taking a postponable request
  // (a streaming read may hold it back) and the longest bank-close time
  int take_pct, close_max;

  // Model state, written from the interface specification
  typedef enum int {
    RUN,
    SELF,
    EXITING
  } sr_e;
  int now;
  int debit[NR];
  int timer[NR];
  bit round_done[NR][NBA];
  sr_e sr_state[NR];
  int exit_at[NR];
  int frame_edge_at;
  int window_end;
  bit frame_prev;

  // The room comes three cycles after the debit and timer it is computed
  // from, with the tick of that cycle counted in
  int room_debit[NR];
  int room_mid[NR];
  int room_ahead[NR];
  int prev_debit[NR];
  int room_elapsed[NR];
  int elapsed_mid[NR];
  int elapsed_ahead[NR];

  // Refresh accounting for the guarantee of the Frame window section
  int ticks[NR];
  int refreshes[NR][NBA];
  int cap_seen;

  // Stand-in state
  bit busy;
  int issue_at;
  logic [`SL_DFI_CMD_W+3:0] taken_fields;
  logic [`SL_DFI_CMD_W+3:0] prev_fields;
  bit prev_valid, prev_force;

  // Fit probe: the stand-in holds a REFab until the last cycle in which it
  // fits (probe_late 0 issues it there, 1 lets it go)
  bit probe_on, probe_late, probe_held;
  int probe_at;
  int n_probe_zero = 0, n_probe_late = 0;

  // Liveness bookkeeping
  int cap_since[NR];
  int rfc1_end_at[NR];
  int rfm_since[`SL_NUM_SB];
  int rfm_held[`SL_NUM_SB];
  int sr_req_since;
  bit check_pullin;
  // With a tiny REFI no scheduler keeps up, so only the exact model checks run
  bit overload;

  // Debit against the cap after a change of the settings, in phases whose
  // stand-in serves a forced round of both ranks in less than half of REFI. A
  // debit above the cap comes down to it by a payment at any phase of the
  // timer, so its next round can miss the next step. It may then be one above
  // the cap, once, and from the time it is below the cap it never passes it.
  bit cap_track;
  bit cap_reached[NR];
  bit cap_below[NR];
  bit cap_above[NR];
  int cap_steps[NR];
  int n_cap_steps = 0, n_cap_settles = 0;

  // Registered outputs as the model expects them next cycle
  bit all_in_prev_model;
  bit soon_prev_model[`SL_NUM_SB];
  bit ref_soon_prev[`SL_NUM_SB];
  bit rfm_pend_prev[`SL_NUM_SB];
  bit rfm_pend_prev2[`SL_NUM_SB];
  bit ref_done_prev;
  logic [`SL_DFI_CMD_W+3:0] done_fields;

  int checks = 0;
  int errors = 0;
  int n_refab = 0, n_refsb = 0, n_sre = 0, n_srx = 0, n_forced = 0, n_withdraw = 0;
  int n_drain_forced = 0;
  int n_rfm_refsb = 0, n_round_pend = 0;

  // RFMsb stand-in: the group whose RFMsb the scheduler has taken, its issue
  // cycle, and the end of tRFMsb per group
  int rfm_taken = -1;
  int rfm_issue_at;
  int rfm_taken_at;
  int rfm_end[`SL_NUM_SB];
  int n_rfm_issued = 0, n_rfm_slipped = 0, n_rfm_withdrawn = 0;
  // Longest time a taken RFMsb holds every refresh, 0 without the stand-in
  int rfm_hold_max = 0;
  bit slip_watch[`SL_NUM_SB];
  int n_window_ab = 0, n_resets = 0;
  string test_name;
  bit trace;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("%0t ERROR cycle %0d: %s", $time, now, message);
  endtask

  task automatic check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endtask

  function automatic bit used(int r);
    return (r == 0) || rank1_used;
  endfunction

  function automatic int cap_eff();
    return (cap == 0) ? 1 : cap;
  endfunction

  function automatic bit refreshing(int r);
    return used(r) && ref_en && ctrl_enable && (sr_state[r] == RUN);
  endfunction

  // Window cycles left for an issue in cycle t: the window opened by the edge
  // in cycle e covers cycles e+1 to e+LEN, and the DFI takes a command two
  // edges after its done, so an issue in t needs t + RFC1 at or before e + LEN
  function automatic bit refab_fits(int t);
    return (frame_edge_at != NEVER) && (t > frame_edge_at) && (t + rfc1 <= window_end);
  endfunction

  function automatic int window_left(int t);
    return (frame_edge_at == NEVER || t > window_end - 1) ? 0 : window_end - t;
  endfunction

  function automatic bit soon(int r, int b);
    bit tick_soon = (refi - 1 - timer[r]) <= rfmsb + SOON_LEAD;
    return refreshing(
        r
    ) && sb_mode && !round_done[r][b] &&
        ((debit[r] >= cap_eff()) || ((debit[r] == cap_eff() - 1) && tick_soon));
  endfunction

  task automatic drive_cfg();
    cfg_age = 0;
    ref_cfg    = $urandom & 32'hFFFF_F00C;
    ref_cfg[0] = ref_en;
    ref_cfg[1] = sb_mode;
    ref_cfg[7:4] = 4'(cap);
    ref_cfg[11:8] = 4'(pullin);
    ref_window = {16'($urandom), 16'(win_len)};
    tim4 = {8'(rfmsb), 24'($urandom)};
    tim5 = {16'(txs), 16'(rfc1)};
    tim6 = {16'($urandom), 16'(refi)};
    map_cfg = $urandom;
    map_cfg[8] = rank1_used;
  endtask

  task automatic model_reset();
    for (int r = 0; r < NR; r++) begin
      debit[r] = 0;
      timer[r] = 0;
      // The reset room stages hold no intervals
      room_ahead[r] = cap_eff();
      room_mid[r] = cap_eff();
      elapsed_ahead[r] = 0;
      elapsed_mid[r] = 0;
      sr_state[r] = RUN;
      exit_at[r] = NEVER;
      ticks[r] = 0;
      cap_since[r] = NEVER;
      rfc1_end_at[r] = NEVER;
      for (int b = 0; b < NBA; b++) begin
        round_done[r][b] = 1'b0;
        refreshes[r][b]  = 0;
      end
    end
    for (int g = 0; g < `SL_NUM_SB; g++) begin
      rfm_since[g] = NEVER;
      rfm_held[g]  = 0;
    end
    frame_edge_at = NEVER;
    window_end = NEVER;
    frame_prev = 1'b0;
    busy = 1'b0;
    probe_held = 1'b0;
    prev_valid = 1'b0;
    prev_force = 1'b0;
    cap_seen = cap_eff();
    sr_req_since = NEVER;
    all_in_prev_model = 1'b0;
    ref_done_prev = 1'b0;
    for (int g = 0; g < `SL_NUM_SB; g++) begin
      soon_prev_model[g] = 1'b0;
      ref_soon_prev[g] = 1'b0;
      rfm_pend_prev[g] = 1'b0;
      rfm_pend_prev2[g] = 1'b0;
      rfm_end[g] = NEVER;
      slip_watch[g] = 1'b0;
    end
    rfm_taken = -1;
  endtask

  // Cycles since the last configuration change
  int cfg_age = 0;
  int n_room_checks = 0, n_window_checks = 0;

  // Cycles left before the debit reaches the cap, less the 32-cycle margin
  function automatic longint room_model(int r);
    int unit = (refi == 0) ? 1 : refi;
    longint full = (room_debit[r] >= cap_eff()) ? 0 : longint'(cap_eff() - room_debit[r]) * unit;
    longint lag = room_elapsed[r] + 32;
    return (full > lag) ? full - lag : 0;
  endfunction

  // Model: advance by the events of the current cycle, whose inputs are set
  task automatic model_cycle();
    bit refr[NR];
    bit pay [NR];
    for (int rr = 0; rr < NR; rr++) begin
      refr[rr] = refreshing(rr);
      pay[rr] = 1'b0;
      room_debit[rr] = room_mid[rr];
      room_mid[rr] = room_ahead[rr];
      room_ahead[rr] = debit[rr] + ((refr[rr] && timer[rr] >= refi - 1) ? 1 : 0);
      room_elapsed[rr] = elapsed_mid[rr];
      elapsed_mid[rr] = elapsed_ahead[rr];
      elapsed_ahead[rr] = (refr[rr] && timer[rr] >= refi - 1) ? 0 : timer[rr];
    end

    // What the registered outputs will show next cycle
    begin
      bit all_in = 1'b1;
      for (int rr = 0; rr < NR; rr++) if (used(rr) && sr_state[rr] != SELF) all_in = 1'b0;
      all_in_prev_model = all_in;
    end
    for (int g = 0; g < `SL_NUM_SB; g++) soon_prev_model[g] = soon(g / NBA, g % NBA);

    // The issued command
    if (ref_done) begin
      logic [`SL_DFI_CMD_W-1:0] c = done_fields[`SL_DFI_CMD_W+3:4];
      bit ab = done_fields[3];
      int rk = done_fields[2];
      int ba = done_fields[1:0];
      if (c == `SL_CMD_REF && ab) begin
        n_refab++;
        if (refab_fits(now)) n_window_ab++;
        check(!sb_mode || refab_fits(now), $sformatf(
              "REFab issued in cycle %0d outside its window (end %0d, RFC1 %0d)",
              now,
              window_end,
              rfc1
              ));
        for (int b = 0; b < NBA; b++) refreshes[rk][b]++;
        pay[rk] = 1'b1;
        rfc1_end_at[rk] = now + rfc1;
      end else if (c == `SL_CMD_REF) begin
        // A REFsb that the debit does not owe yet goes only in place of an
        // RFMsb that still waited when the request was last decided, two
        // cycles before the done
        check(
            debit[rk] >= 1 || rfm_pend_prev2[rk*NBA+ba], $sformatf(
            "REFsb of rank %0d ba %0d with the debit at %0d and no RFMsb waiting", rk, ba, debit[rk]
            ));
        n_refsb++;
        refreshes[rk][ba]++;
        round_done[rk][ba] = 1'b1;
        if (round_done[rk][0] && round_done[rk][1] && round_done[rk][2] && round_done[rk][3]) begin
          for (int b = 0; b < NBA; b++) round_done[rk][b] = 1'b0;
          pay[rk] = 1'b1;
        end
      end else if (c == `SL_CMD_SRE) begin
        n_sre++;
        sr_state[rk] = SELF;
      end else if (c == `SL_CMD_SRX) begin
        n_srx++;
        sr_state[rk] = EXITING;
        // The SRX is on the DFI one cycle after its done, and the rank refreshes
        // again once tXS has passed from there
        exit_at[rk]  = now + 1 + ((txs < 1) ? 1 : txs);
      end
    end

    // Timers and debit: a payment never takes the debit below -PULLIN, and a
    // tick adds one up to 15
    for (int rr = 0; rr < NR; rr++) begin
      if (pay[rr] && debit[rr] > -pullin) debit[rr]--;
      if (refr[rr]) begin
        if (timer[rr] >= refi - 1) begin
          timer[rr] = 0;
          ticks[rr]++;
          if (debit[rr] < 15) debit[rr]++;
        end else begin
          timer[rr]++;
        end
      end
      if (sr_state[rr] == EXITING && now + 1 >= exit_at[rr]) begin
        sr_state[rr] = RUN;
        debit[rr] = 0;
        timer[rr] = 0;
        ticks[rr] = 0;
        for (int b = 0; b < NBA; b++) begin
          round_done[rr][b] = 1'b0;
          refreshes[rr][b]  = 0;
        end
      end
    end

    // Frame window
    if (frame_sync && !frame_prev) begin
      frame_edge_at = now;
      window_end = now + win_len;
    end
    frame_prev = frame_sync;
    for (int g = 0; g < `SL_NUM_SB; g++) begin
      ref_soon_prev[g]  = ref_soon[g];
      rfm_pend_prev2[g] = rfm_pend_prev[g];
      rfm_pend_prev[g]  = rfm_pend[g];
    end
    prev_valid = ref_valid;
    prev_force = ref_force;
    prev_fields = {ref_cmd, ref_ab, ref_rank, ref_ba};
    ref_done_prev = ref_done;
  endtask

  // One cycle: the model takes the current cycle, then the outputs of the
  // next cycle are checked and the stand-in sets that cycle's done
  task automatic step();
    logic [`SL_DFI_CMD_W+3:0] fields;
    logic [NR-1:0] quiesced;
    int r;
    if (rst_n) model_cycle();
    quiesced = quiesce_hold;
    @(posedge clk);
    #0.1;
    now++;
    ref_done = 1'b0;
    if (!rst_n) return;
    fields = {ref_cmd, ref_ab, ref_rank, ref_ba};
    if (trace)
      $display(
          "%0d v%b c%0d ab%b r%0d ba%0d f%b done%b busy%b soon%b pend%b debit %0d %0d round %b%b%b%b %b%b%b%b",
          now,
          ref_valid,
          ref_cmd,
          ref_ab,
          ref_rank,
          ref_ba,
          ref_force,
          ref_done_prev,
          busy,
          ref_soon,
          rfm_pend,
          debit[0],
          debit[1],
          round_done[0][3],
          round_done[0][2],
          round_done[0][1],
          round_done[0][0],
          round_done[1][3],
          round_done[1][2],
          round_done[1][1],
          round_done[1][0]
      );

    // Start-check figures against the model
    cfg_age++;
    if (cfg_age > 3) begin
      for (int rr = 0; rr < NR; rr++) begin
        n_room_checks++;
        check(ref_room[rr*`SL_REF_ROOM_W+:`SL_REF_ROOM_W] == room_model(rr), $sformatf(
              "rank %0d room %0d, model %0d",
              rr,
              ref_room[rr*`SL_REF_ROOM_W+:`SL_REF_ROOM_W],
              room_model(
                  rr
              )
              ));
      end
    end
    begin
      int left = (frame_edge_at != NEVER && now > frame_edge_at && now <= window_end) ?
          window_end - now + 1 : 0;
      n_window_checks++;
      check(win_left == left, $sformatf("window cycles left %0d, model %0d", win_left, left));
    end

    // Outputs against the model
    for (int rr = 0; rr < NR; rr++) begin
      check($signed(dut.debit_reg[rr]) == debit[rr], $sformatf(
            "rank %0d debit %0d, model %0d", rr, $signed(dut.debit_reg[rr]), debit[rr]));
      if (!overload) begin
        check(debit[rr] <= cap_seen + 1, $sformatf(
              "rank %0d debit %0d above the cap %0d plus one", rr, debit[rr], cap_seen));
        for (int b = 0; b < NBA; b++) begin
          check(refreshes[rr][b] >= ticks[rr] - cap_seen - 1, $sformatf(
                "rank %0d ba %0d has %0d refreshes after %0d intervals",
                rr,
                b,
                refreshes[rr][b],
                ticks[rr]
                ));
        end
      end
    end
    if (cap_track) begin
      for (int rr = 0; rr < NR; rr++) begin
        if (cap_below[rr]) begin
          check(
              debit[rr] <= cap_eff(), $sformatf(
              "rank %0d debit %0d above the cap %0d after it was below it", rr, debit[rr], cap_eff()
              ));
        end else if (cap_reached[rr]) begin
          check(debit[rr] <= cap_eff() + 1, $sformatf(
                "rank %0d debit %0d more than one above the cap %0d after reaching it",
                rr,
                debit[rr],
                cap_eff()
                ));
          if (debit[rr] == cap_eff() + 1 && prev_debit[rr] == cap_eff()) begin
            cap_steps[rr]++;
            n_cap_steps++;
            check(cap_steps[rr] == 1, $sformatf(
                  "rank %0d debit stepped past the cap %0d twice before it came below it",
                  rr,
                  cap_eff()
                  ));
          end
        end
        if (debit[rr] > cap_eff() && !cap_reached[rr]) cap_above[rr] = 1'b1;
        if (debit[rr] <= cap_eff()) cap_reached[rr] = 1'b1;
        if (debit[rr] < cap_eff() && !cap_below[rr]) begin
          cap_below[rr] = 1'b1;
          if (cap_above[rr]) n_cap_settles++;
        end
      end
    end
    for (int rr = 0; rr < NR; rr++) prev_debit[rr] = debit[rr];
    check(sr_active == all_in_prev_model, $sformatf(
          "sr_active %b, model %b", sr_active, all_in_prev_model));
    // The unit takes a new cap one cycle late, which shows in ref_soon of the
    // cycle after a change while refresh runs
    if (cfg_age > 1) begin
      for (int g = 0; g < `SL_NUM_SB; g++) begin
        check(ref_soon[g] == soon_prev_model[g], $sformatf(
              "ref_soon[%0d] %b, model %b", g, ref_soon[g], soon_prev_model[g]));
      end
    end

    // Requests against the rules
    if (ref_valid) begin
      r = ref_rank;
      if (ref_cmd == `SL_CMD_REF) begin
        check(refreshing(r) || ref_force, "postponable refresh of a rank that does not refresh");
        check(sr_state[r] == RUN, "refresh of a rank in self-refresh");
        // The architecture keeps a rank in tRFC1 of its last REFab free of
        // postponable requests
        if (!ref_force && !prev_valid)
          check(rfc1_end_at[r] == NEVER || now > rfc1_end_at[r],
                "postponable refresh of a rank still in tRFC1");
        if (!ref_ab) begin
          check(sb_mode || ref_force, "REFsb with SB_MODE 0");
          // The architecture offers the REFsb of a group with an RFMsb waiting first
          if (!prev_valid) begin
            bit other_pend = 1'b0;
            for (int b = 0; b < NBA; b++)
            if (rfm_pend_prev[r*NBA+b] && !round_done[r][b]) other_pend = 1'b1;
            check(!other_pend || rfm_pend_prev[r*NBA+ref_ba],
                  "REFsb of a group without a waiting RFMsb offered ahead of one with");
          end
          check(!round_done[r][ref_ba], $sformatf(
                "REFsb of ba %0d already done in the round", ref_ba));
          check(ref_force || debit[r] >= 1, "postponable REFsb with a debit below 1");
        end else if (!ref_force) begin
          check(debit[r] > -pullin, "REFab pulled in below the floor");
          check(!sb_mode || refab_fits(now + 1), "postponable REFab that no longer fits");
        end
        if (ref_force && (!prev_valid || !prev_force)) begin
          int g = r * NBA + ref_ba;
          // The decision was made in the cycle before, when sl_rh saw
          // ref_soon_prev and the group had to be due soon in that cycle too
          bit rfm_case = !ref_ab && rfm_pend_prev[g] && ref_soon_prev[g] && soon_prev_model[g];
          n_forced++;
          if (rfm_case && debit[r] < cap_eff()) n_rfm_refsb++;
          check(debit[r] >= cap_eff() || rfm_case || (prev_valid && prev_force),
                "forced refresh below the cap");
          if (sb_mode && !ref_ab && !rfm_case)
            check(window_left(now) < rfc1 + 2, "forced REFsb while a REFab fits in the window");
          if (sb_mode && ref_ab)
            check(refab_fits(now + 1), "forced REFab that does not fit in the window");
        end
      end else if (ref_cmd == `SL_CMD_SRE) begin
        check(used(r) && sr_state[r] == RUN, "SRE of a rank not running");
      end else begin
        check(ref_cmd == `SL_CMD_SRX && sr_state[r] == SELF, "SRX of a rank not in self-refresh");
      end

      // From the quiesce a rank takes forced refresh and SRX only
      if (quiesced[r]) begin
        check(ref_force && ref_cmd != `SL_CMD_SRE, $sformatf(
              "%s request of rank %0d after its quiesce", ref_force ? "SRE" : "postponable", r));
        if (!ref_hold[r] && ref_force && ref_cmd == `SL_CMD_REF) n_drain_forced++;
      end
    end
    if (prev_valid && !ref_valid && !ref_done_prev) n_withdraw++;

    // Liveness: a forced refresh shows within a few cycles of the cap
    for (int rr = 0; rr < NR; rr++) begin
      if (refreshing(rr) && debit[rr] >= cap_eff() && !ctrl_sr_req && !overload) begin
        if (cap_since[rr] == NEVER) cap_since[rr] = now;
        if (ref_valid && ref_force && ref_rank == rr) cap_since[rr] = now;
        check(now - cap_since[rr] < 3 * (close_max + 8), $sformatf(
              "rank %0d at the cap for %0d cycles without a forced refresh", rr, now - cap_since[rr]
              ));
      end else begin
        cap_since[rr] = NEVER;
      end
    end
    for (int g = 0; g < `SL_NUM_SB; g++) begin
      if (rfm_pend[g] && ref_soon[g] && !ctrl_sr_req && refreshing(g / NBA) && !overload) begin
        // Every REFsb ahead of the group's own can wait for an RFMsb that the
        // stand-in took in the cycle between two requests. The cycles held by
        // RFMsb taken during the wait are added to the longest hold of the one
        // that may already be in progress when it starts.
        if (rfm_since[g] == NEVER) rfm_since[g] = now;
        else if (rfm_taken >= 0 && rfm_taken_at >= rfm_since[g]) rfm_held[g]++;
        check(now - rfm_since[g] < 4 * (close_max + 8) + rfm_hold_max + rfm_held[g], $sformatf(
              "REFsb of group %0d not forced while an RFMsb waits", g));
      end else begin
        rfm_since[g] = NEVER;
        rfm_held[g]  = 0;
      end
    end
    if (ctrl_sr_req && ctrl_enable) begin
      bit all_in = 1'b1;
      for (int rr = 0; rr < NR; rr++) if (used(rr) && sr_state[rr] != SELF) all_in = 1'b0;
      if (sr_req_since == NEVER) sr_req_since = now;
      check(all_in || (now - sr_req_since < 6 * (close_max + 8) + 2 * txs),
            "self-refresh entry stalls");
    end else begin
      sr_req_since = NEVER;
    end

    // A long window with a quick stand-in pulls every rank down to the floor,
    // give or take one interval step during the window
    if (check_pullin && now == window_end - 1) begin
      for (int rr = 0; rr < NR; rr++) begin
        if (refreshing(rr))
          check(debit[rr] <= -pullin + 1, $sformatf(
                "rank %0d debit %0d at the end of a long window, floor %0d", rr, debit[rr], -pullin
                ));
      end
    end

    // Scheduler stand-in: it takes a request, closes banks for a while and
    // issues in cycle t only if the request was valid in cycle t - 1; a
    // request that is withdrawn before it issues is given up
    if (busy && probe_held) begin
      // Valid in cycle t lets the REFab issue in t + 1, so it must be valid up
      // to probe_at - 1 and gone in probe_at
      if (now < probe_at) begin
        check(ref_valid && fields == taken_fields, $sformatf(
              "REFab withdrawn in cycle %0d, before its last fitting cycle %0d", now, probe_at));
      end else begin
        check(prev_valid && prev_fields == taken_fields, $sformatf(
              "REFab that fits with no cycle to spare not requested in cycle %0d", now - 1));
        check(!(ref_valid && fields == taken_fields), $sformatf(
              "REFab still requested in cycle %0d, when it would end after the window", now));
        if (probe_late) begin
          n_probe_late++;
        end else begin
          n_probe_zero++;
          ref_done = 1'b1;
          done_fields = taken_fields;
        end
        busy = 1'b0;
        probe_held = 1'b0;
      end
      if (!ref_valid && now < probe_at) begin
        busy = 1'b0;
        probe_held = 1'b0;
      end
    end else if (busy) begin
      check(!prev_valid || !ref_valid || fields == taken_fields, "request changed while valid");
      if (now >= issue_at && prev_valid && prev_fields == taken_fields && ctrl_enable &&
          !rfm_blocks(
              taken_fields
          )) begin
        ref_done = 1'b1;
        done_fields = taken_fields;
        busy = 1'b0;
      end else if (!ref_valid) begin
        busy = 1'b0;
      end
    end else if (probe_on && ref_valid && ref_cmd == `SL_CMD_REF && ref_ab && refab_fits(
            now + 1
        )) begin
      busy = 1'b1;
      probe_held = 1'b1;
      taken_fields = fields;
      probe_at = window_end - rfc1;
    end else if (ref_valid && (ref_force || $urandom_range(0, 99) < take_pct)) begin
      busy = 1'b1;
      taken_fields = fields;
      issue_at = now + 3 + $urandom_range(0, close_max);
    end
  endtask

  // The scheduler runs one maintenance operation at a time, so a taken RFMsb
  // holds every refresh until it issues, and a REF of its group until tRFMsb
  // has passed
  function automatic bit rfm_blocks(logic [`SL_DFI_CMD_W+3:0] f);
    if (rfm_taken >= 0) return 1'b1;
    for (int b = 0; b < NBA; b++) begin
      int g = int'(f[2]) * NBA + b;
      if ((f[3] || f[1:0] == b) && rfm_end[g] != NEVER && now < rfm_end[g]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    ref_done = 1'b0;
    n_resets++;
    repeat (cycles) step();
    model_reset();
    rst_n = 1'b1;
  endtask

  // Phase settings
  task automatic set_phase(int refi_v, int rfc1_v, int len_v, int cap_v, int pullin_v, bit sb_v,
                           bit rank1_v);
    refi = refi_v;
    rfc1 = rfc1_v;
    win_len = len_v;
    cap = cap_v;
    pullin = pullin_v;
    sb_mode = sb_v;
    rank1_used = rank1_v;
    ref_en = 1'b1;
    if (cap_eff() > cap_seen) cap_seen = cap_eff();
    cap_restart();
    drive_cfg();
  endtask

  function automatic void cap_restart();
    for (int r = 0; r < NR; r++) begin
      cap_reached[r] = 1'b0;
      cap_below[r]   = 1'b0;
      cap_above[r]   = 1'b0;
      cap_steps[r]   = 0;
    end
  endfunction

  // DEBIT_CAP alone, which may be written while refresh runs
  task automatic set_cap(int cap_v);
    cap = cap_v;
    if (cap_eff() > cap_seen) cap_seen = cap_eff();
    cap_restart();
    cfg_age = 0;
    ref_cfg[7:4] = 4'(cap);
  endtask

  // Configuration changes are made with ENABLE low, as software does
  task automatic reconfigure(int refi_v, int rfc1_v, int len_v, int cap_v, int pullin_v, bit sb_v,
                             bit rank1_v);
    ctrl_enable = 1'b0;
    run(3 + close_max + 4);
    set_phase(refi_v, rfc1_v, len_v, cap_v, pullin_v, sb_v, rank1_v);
    run(3);
    ctrl_enable = 1'b1;
  endtask

  task automatic frame_pulse(int high_cycles);
    frame_sync = 1'b1;
    run(high_cycles);
    frame_sync = 1'b0;
  endtask

  // A refresh done in this cycle that covers the banks of group g
  function automatic bit refresh_covers(int g);
    return ref_done && ref_cmd == `SL_CMD_REF && ref_rank == g / NBA &&
        (ref_ab || ref_ba == g % NBA);
  endfunction

  // rfm_pend as sl_rh drives it: raised now and then, cleared once a
  // refresh has covered the group
  task automatic rfm_traffic(int cycles, int per_mille);
    repeat (cycles) begin
      for (int g = 0; g < `SL_NUM_SB; g++) begin
        if (!rfm_pend[g] && $urandom_range(0, 999) < per_mille) rfm_pend[g] = 1'b1;
        else if (rfm_pend[g] && refresh_covers(g)) rfm_pend[g] = 1'b0;
        else if (rfm_pend[g] && !ref_soon[g] && $urandom_range(0, 99) < 2) rfm_pend[g] = 1'b0;
      end
      step();
    end
  endtask

  // rfm_pend with the lag of sl_rh, whose counts take a REF two cycles after
  // its done, so the group's flag is still high in the cycle after it. An
  // RFMsb of its own clears the flag now and then while ref_soon is low.
  localparam int RH_LAG = 2;
  int pend_clear_at[`SL_NUM_SB];

  task automatic rfm_traffic_lagged(int cycles, int per_mille);
    for (int g = 0; g < `SL_NUM_SB; g++) pend_clear_at[g] = NEVER;
    repeat (cycles) begin
      for (int g = 0; g < `SL_NUM_SB; g++) begin
        int rk = g / NBA;
        bit covers = refresh_covers(g);
        if (covers && rfm_pend[g]) begin
          pend_clear_at[g] = now + RH_LAG;
          // The last REFsb of a round, with the group's flag left high over
          // the payment
          if (!ref_ab) begin
            bit last = 1'b1;
            for (int b = 0; b < NBA; b++) if (b != g % NBA && !round_done[rk][b]) last = 1'b0;
            if (last) n_round_pend++;
          end
        end
        if (pend_clear_at[g] != NEVER && now >= pend_clear_at[g]) begin
          rfm_pend[g] = 1'b0;
          pend_clear_at[g] = NEVER;
        end else if (!rfm_pend[g] && $urandom_range(0, 999) < per_mille) begin
          rfm_pend[g] = 1'b1;
        end else if (rfm_pend[g] && pend_clear_at[g] == NEVER && !ref_soon[g] && $urandom_range(
                0, 99
            ) < 2) begin
          rfm_pend[g] = 1'b0;
        end
      end
      step();
    end
  endtask

  // rfm_pend with an RFMsb stand-in. The scheduler takes an RFMsb while the
  // group is not due soon, as sl_rh shows it, and issues it after closing the
  // banks, so ref_soon may rise in between. The RFMsb then still issues, its
  // counts fall with the lag of sl_rh, and the REFsb forced in its place must
  // be withdrawn rather than follow it below the cap.
  task automatic rfm_traffic_taken(int cycles, int per_mille, int take_per_mille);
    for (int g = 0; g < `SL_NUM_SB; g++) pend_clear_at[g] = NEVER;
    repeat (cycles) begin
      // The taken RFMsb issues
      if (rfm_taken >= 0 && now >= rfm_issue_at) begin
        rfm_end[rfm_taken] = now + rfmsb;
        pend_clear_at[rfm_taken] = now + RH_LAG;
        n_rfm_issued++;
        if (ref_valid && ref_force && !ref_ab && ref_cmd == `SL_CMD_REF &&
            ref_rank * NBA + ref_ba == rfm_taken && debit[ref_rank] < cap_eff()) begin
          n_rfm_slipped++;
          slip_watch[rfm_taken] = 1'b1;
        end
        rfm_taken = -1;
      end
      for (int g = 0; g < `SL_NUM_SB; g++) begin
        bit covers = refresh_covers(g);
        if (covers && rfm_pend[g]) pend_clear_at[g] = now + RH_LAG;
        if (covers) slip_watch[g] = 1'b0;
        if (slip_watch[g] && !(ref_valid && ref_rank * NBA + ref_ba == g)) begin
          n_rfm_withdrawn++;
          slip_watch[g] = 1'b0;
        end
        if (pend_clear_at[g] != NEVER && now >= pend_clear_at[g]) begin
          rfm_pend[g] = 1'b0;
          pend_clear_at[g] = NEVER;
        end else if (!rfm_pend[g] && $urandom_range(0, 999) < per_mille) begin
          rfm_pend[g] = 1'b1;
        end
        if (rfm_taken < 0 && !busy && rfm_pend[g] && !ref_soon[g] && pend_clear_at[g] == NEVER &&
            (rfm_end[g] == NEVER || now >= rfm_end[g]) && ctrl_enable &&
            $urandom_range(
                0, 999
            ) < take_per_mille) begin
          rfm_taken = g;
          rfm_issue_at = now + $urandom_range(3, SOON_LEAD);
          rfm_taken_at = now;
        end
      end
      step();
    end
  endtask

  // Tests
  task automatic test_debit();
    // No window for several intervals: postponable rounds, forced at the cap
    take_pct = 2;
    set_phase(120, 30, 300, 3, 2, 1'b1, 1'b1);
    run(120 * 30);
    take_pct = 60;
    run(120 * 10);
    take_pct = 0;
    run(120 * 10);
  endtask

  // A held rank takes only forced refresh while its queued requests drain,
  // then gets no request from the closing while its debit goes on. Some
  // drains outlast several intervals, so the debit reaches the cap in them.
  // Each closed hold is as long as the room allows, as the repair unit's
  // start check makes it.
  int n_holds = 0, n_held_cycles = 0, n_drain_cycles = 0;

  task automatic test_hold();
    take_pct = 30;
    set_phase(200, 40, 700, 6, 2, $urandom_range(0, 1), 1'b1);
    run(2000);
    repeat (12) begin
      int r = $urandom_range(0, NR - 1);
      longint room = ref_room[r*`SL_REF_ROOM_W+:`SL_REF_ROOM_W];
      int len = int'(room / 2);
      if ($urandom_range(0, 2) == 0) frame_pulse($urandom_range(1, 4));
      if (len < 20) begin
        run(300);
        continue;
      end
      quiesce_hold[r] = 1'b1;
      repeat ($urandom_range(
          0, 1
      ) ? $urandom_range(
          0, 400
      ) : $urandom_range(
          1000, 2000
      )) begin
        n_drain_cycles++;
        run(1);
      end
      room = ref_room[r*`SL_REF_ROOM_W+:`SL_REF_ROOM_W];
      len = int'(room / 2);
      ref_hold[r] = 1'b1;
      n_holds++;
      run(1);
      for (int i = 0; i < len; i++) begin
        check(!(ref_valid && ref_rank == r), $sformatf("request of held rank %0d", r));
        n_held_cycles++;
        run(1);
      end
      quiesce_hold[r] = 1'b0;
      ref_hold[r] = 1'b0;
      run($urandom_range(200, 1500));
    end
    check(n_holds > 4, $sformatf("only %0d holds", n_holds));
    check(n_drain_forced > 0, "no forced refresh of a rank while its queued requests drained");
  endtask

  task automatic test_window();
    take_pct = 30;
    set_phase(150, 40, 400, 4, 4, 1'b1, 1'b1);
    run(600);
    repeat (6) begin
      frame_pulse($urandom_range(1, 20));
      run($urandom_range(100, 900));
    end
    // Edges inside a window restart it
    repeat (4) begin
      frame_pulse(2);
      run($urandom_range(50, 300));
    end
    // Windows that barely fit one REFab, and ones that fit none
    reconfigure(150, 40, 43, 4, 4, 1'b1, 1'b1);
    repeat (6) begin
      frame_pulse(1);
      run($urandom_range(60, 400));
    end
    reconfigure(150, 40, 30, 4, 4, 1'b1, 1'b1);
    repeat (4) begin
      frame_pulse(1);
      run(200);
    end
    // Long windows, a few intervals apart
    reconfigure(1500, 40, 3000, 4, 4, 1'b1, 1'b1);
    check_pullin = 1'b1;
    repeat (3) begin
      run($urandom_range(1500, 4000));
      frame_pulse(1);
      run(3100);
    end
    check_pullin = 1'b0;
  endtask

  task automatic test_cap_frame();
    // The debit reaches the cap just as a frame starts
    take_pct = 0;
    set_phase(100, 25, 300, 2, 2, 1'b1, 1'b1);
    for (int k = 0; k < 9; k++) begin
      int wait_cycles = 0;
      while (debit[0] < cap_eff() - 1 || timer[0] < refi - 2 - k % 3) begin
        step();
        wait_cycles++;
        if (wait_cycles > 4000) break;
      end
      frame_sync = 1'b1;
      run(2);
      frame_sync = 1'b0;
      run(350);
      if (k == 3) reconfigure(100, 25, 20, 2, 2, 1'b1, 1'b1);
      // A window that fits a REFab only if the banks close quickly, so a
      // forced REFab is often withdrawn for the forced REFsb
      if (k == 5) begin
        close_max = 30;
        reconfigure(300, 25, 30, 2, 2, 1'b1, 1'b1);
      end
    end
  endtask

  // A REFab held to the last cycle it fits in, then issued there or let go,
  // for window lengths that put that cycle 2 to 9 cycles after the edge. With
  // a debit of 0 a missed REFab waits, with 1 the REFsb round follows, and at
  // the cap it was forced and the forced REFsb round follows.
  task automatic test_fit();
    bit seen_sb, seen_forced_sb, seen_any;
    probe_on  = 1'b1;
    close_max = 0;
    for (int late = 0; late < 2; late++) begin
      for (int debit_case = 0; debit_case < 3; debit_case++) begin
        for (int extra = 2; extra <= 9; extra++) begin
          int lead = (debit_case == 0) ? 5 : 97 + extra % 3;
          int zero_before = n_probe_zero;
          int late_before = n_probe_late;
          probe_late = late;
          take_pct   = 0;
          do_reset(2);
          set_phase((debit_case == 0) ? 2000 : 100, 40, 40 + extra, (debit_case == 2) ? 1 : 4, 4,
                    1'b1, extra % 2);
          run(lead);
          frame_pulse(1);
          run(extra + 1);
          seen_sb = 1'b0;
          seen_forced_sb = 1'b0;
          seen_any = 1'b0;
          repeat (40) begin
            step();
            if (ref_valid) seen_any = 1'b1;
            if (ref_valid && ref_cmd == `SL_CMD_REF && !ref_ab) begin
              seen_sb = 1'b1;
              if (ref_force) seen_forced_sb = 1'b1;
            end
          end
          if (late) begin
            check(n_probe_late == late_before + 1, $sformatf(
                  "REFab in a window of RFC1 + %0d not let go one cycle late", extra));
            if (debit_case == 1) check(seen_sb, "no REFsb requested after the missed REFab");
            else if (debit_case == 2)
              check(seen_forced_sb, "no forced REFsb after the missed forced REFab");
            else check(!seen_any, "request after a missed REFab with no debit");
          end else begin
            check(n_probe_zero == zero_before + 1, $sformatf(
                  "REFab in a window of RFC1 + %0d not issued with no cycle to spare", extra));
          end
          take_pct = 100;
          run(300);
        end
      end
    end
    probe_on = 1'b0;
    // Windows one and two cycles short of the first fitting issue get no REFab
    take_pct = 100;
    for (int extra = 0; extra < 2; extra++) begin
      int refab_before = n_refab;
      do_reset(2);
      set_phase(2000, 40, 40 + extra, 4, 4, 1'b1, 1'b1);
      run(5);
      frame_pulse(1);
      run(100);
      check(n_refab == refab_before, $sformatf("REFab in a window of RFC1 + %0d", extra));
    end
  endtask

  task automatic test_sb0();
    take_pct = 20;
    set_phase(110, 30, 250, 3, 3, 1'b0, 1'b1);
    run(3000);
    repeat (5) begin
      frame_pulse(3);
      run($urandom_range(100, 600));
    end
    take_pct = 0;
    run(1500);
  endtask

  task automatic test_sr();
    take_pct = 25;
    set_phase(130, 30, 300, 3, 2, 1'b1, 1'b1);
    run(900);
    repeat (3) begin
      ctrl_sr_req = 1'b1;
      run($urandom_range(200, 800));
      check(sr_active == 1'b1, "SR_ACTIVE low after self-refresh entry");
      ctrl_sr_req = 1'b0;
      run($urandom_range(150, 600));
      check(sr_active == 1'b0, "SR_ACTIVE high after self-refresh exit");
    end
    // One rank in use
    reconfigure(130, 30, 300, 3, 2, 1'b1, 1'b0);
    ctrl_sr_req = 1'b1;
    run(300);
    check(sr_active == 1'b1, "SR_ACTIVE low with one rank in use");
    ctrl_sr_req = 1'b0;
    run(600);
    // Short requests that end before the SRE
    ctrl_sr_req = 1'b1;
    run(2);
    ctrl_sr_req = 1'b0;
    run(500);
  endtask

  task automatic test_rfm();
    take_pct = 3;
    set_phase(300, 25, 300, 3, 2, 1'b1, 1'b1);
    rfm_traffic(20000, 8);
    rfm_pend = '0;
    run(200);
  endtask

  // Forced rounds only, with RFMsb requests raised often and lowered with the
  // lag of sl_rh. The group of a round's last REFsb still has its flag up as
  // the round is paid, and it must not get a forced REFsb of the next round
  // until it is due soon again. DEBIT_CAP 1 with no pull-in leaves the debit
  // at 0 after each round, and DEBIT_CAP 3 leaves it one below the cap.
  task automatic test_rfm_round();
    take_pct  = 0;
    close_max = 8;
    reconfigure(300, 25, 300, 1, 0, 1'b1, 1'b0);
    rfm_traffic_lagged(15000, 10);
    reconfigure(250, 25, 300, 3, 2, 1'b1, 1'b0);
    rfm_traffic_lagged(15000, 10);
    close_max = 0;
    reconfigure(250, 25, 300, 1, 0, 1'b1, 1'b1);
    rfm_traffic_lagged(15000, 3);
    rfm_pend = '0;
    run(200);
    $display(
        "rounds paid with the last group's RFMsb waiting %0d, REFsb below the cap for an RFMsb %0d",
        n_round_pend, n_rfm_refsb);
    check(n_round_pend >= 20, $sformatf("only %0d rounds paid with an RFMsb waiting", n_round_pend
          ));
    check(n_rfm_refsb > 0, "no REFsb forced below the cap for an RFMsb");
  endtask

  // RFMsb requests that the scheduler takes just before their group becomes
  // due soon, at DEBIT_CAP 1 with no pull-in, so a REFsb after the RFMsb
  // would find the debit at 0, at DEBIT_CAP 3, and on two ranks with fewer
  // requests, because every REFsb then waits for the other rank's as well
  task automatic test_rfm_taken();
    take_pct = 0;
    close_max = 8;
    rfm_hold_max = SOON_LEAD;
    reconfigure(300, 25, 300, 1, 0, 1'b1, 1'b0);
    rfm_traffic_taken(30000, 20, 30);
    reconfigure(250, 25, 300, 3, 2, 1'b1, 1'b0);
    rfm_traffic_taken(20000, 20, 30);
    reconfigure(250, 25, 300, 1, 0, 1'b1, 1'b1);
    rfm_traffic_taken(20000, 4, 30);
    while (rfm_taken >= 0) rfm_traffic_taken(1, 0, 0);
    rfm_pend = '0;
    run(200);
    $display(
        "RFMsb issued %0d, with the REFsb of their group forced in their place %0d, withdrawn %0d",
        n_rfm_issued, n_rfm_slipped, n_rfm_withdrawn);
    check(n_rfm_slipped >= 20, $sformatf(
          "only %0d RFMsb issued with a REFsb forced in their place", n_rfm_slipped));
    check(n_rfm_withdrawn >= 20, $sformatf(
          "only %0d REFsb withdrawn after their RFMsb", n_rfm_withdrawn));
  endtask

  task automatic test_reset();
    take_pct  = 30;
    close_max = 30;
    set_phase(300, 30, 400, 2, 2, 1'b1, 1'b1);
    // In the middle of a REFab
    run(400);
    frame_pulse(1);
    begin
      int guard = 0;
      while (!(busy && ref_cmd == `SL_CMD_REF && ref_ab) && guard < 2000) begin
        step();
        guard++;
      end
    end
    run(2);
    do_reset(1);
    check(ref_valid == 1'b0, "request after reset");
    run(700);
    // In the middle of a forced REFsb round
    take_pct = 0;
    begin
      int guard = 0;
      while (!(ref_valid && ref_force && !ref_ab && round_done[ref_rank][0] +
                round_done[ref_rank][1] + round_done[ref_rank][2] + round_done[ref_rank][3] >= 1)
             && guard < 5000) begin
        step();
        guard++;
      end
    end
    do_reset(2);
    set_phase(300, 30, 400, 2, 2, 1'b1, 1'b1);
    run(900);
    // In the middle of self-refresh
    take_pct = 30;
    ctrl_sr_req = 1'b1;
    run(400);
    do_reset(3);
    run(100);
    ctrl_sr_req = 1'b0;
    run(900);
  endtask

  task automatic test_overload();
    // REFI 0 and 1 step the debit every cycle up to 15, and a REFI below
    // tRFMsb keeps every group due soon
    overload = 1'b1;
    take_pct = 40;
    rfmsb = 20;
    reconfigure(0, 10, 100, 6, 3, 1'b1, 1'b1);
    rfm_traffic(600, 20);
    reconfigure(1, 10, 100, 15, 3, 1'b0, 1'b1);
    run(600);
    reconfigure(5, 10, 100, 4, 3, 1'b1, 1'b1);
    repeat (3) begin
      frame_pulse(1);
      rfm_traffic(300, 20);
    end
    rfm_pend = '0;
    // Back to a rate the stand-in can serve: the debit drains to the cap
    reconfigure(400, 10, 100, 4, 3, 1'b1, 1'b1);
    cap_track = 1'b1;
    run(3000);
    check(debit[0] <= cap_eff() && debit[1] <= cap_eff(), "debit not drained after the overload");
    check(cap_below[0] && cap_below[1], "debit not below the cap after the overload");
  endtask

  // DEBIT_CAP lowered from 8 to 4 while the debit sits at 7, at a sweep of
  // cycles before the next timer step. The drain of three rounds reaches the
  // new cap just before the step at some of them, and the step then takes the
  // debit one above the cap for the rest of the round. The stand-in answers
  // at once and only forced requests, so every simulator builds the same case.
  task automatic test_lower_cap();
    int guard;
    take_pct  = 0;
    close_max = 0;
    cap_track = 1'b1;
    set_phase(300, 20, 100, 8, 2, 1'b1, 1'b0);
    for (int lead = 40; lead <= 160; lead += 4) begin
      set_cap(8);
      guard = 0;
      while (!(debit[0] == 7 && timer[0] == refi - lead) && guard < 5000) begin
        step();
        guard++;
      end
      check(guard < 5000, $sformatf("debit never at 7 with the step %0d cycles ahead", lead));
      set_cap(4);
      run(2 * refi);
      check(cap_below[0], $sformatf("debit not below the lowered cap, step %0d cycles ahead", lead
            ));
    end
    check(n_cap_steps > 0, "the debit never stepped past the lowered cap after reaching it");
  endtask

  task automatic test_random();
    repeat (12) begin
      int refi_v = $urandom_range(40, 300);
      int rfc1_v = $urandom_range(5, 60);
      int len_v = $urandom_range(0, 3) == 0 ? $urandom_range(0, 80) : $urandom_range(80, 900);
      int cap_v = $urandom_range(0, 8);
      int pullin_v = $urandom_range(0, 6);
      bit sb_v = $urandom_range(0, 3) != 0;
      bit r1 = $urandom_range(0, 3) != 0;
      // The stand-in must be able to keep up: a forced round fits in a few intervals
      close_max = $urandom_range(3, 40);
      if (refi_v < 6 * (close_max + 6)) close_max = refi_v / 6 - 6;
      if (close_max < 0) close_max = 0;
      take_pct = $urandom_range(0, 60);
      txs = $urandom_range(0, 40);
      rfmsb = $urandom_range(0, 60);
      reconfigure(refi_v, rfc1_v, len_v, cap_v, pullin_v, sb_v, r1);
      repeat ($urandom_range(
          5, 25
      )) begin
        int what = $urandom_range(0, 9);
        if (what < 4) begin
          frame_pulse($urandom_range(1, 5));
        end else if (what == 4) begin
          ctrl_sr_req = ~ctrl_sr_req;
        end else if (what == 5 && $urandom_range(0, 3) == 0) begin
          do_reset($urandom_range(1, 3));
          set_phase(refi_v, rfc1_v, len_v, cap_v, pullin_v, sb_v, r1);
        end else if (what == 6) begin
          ctrl_enable = 1'b0;
          run($urandom_range(1, 200));
          ctrl_enable = 1'b1;
        end else if (what == 7) begin
          ref_en = 1'b0;
          drive_cfg();
          run($urandom_range(1, 300));
          ref_en = 1'b1;
          drive_cfg();
        end
        rfm_traffic($urandom_range(50, 800), 3);
      end
      ctrl_sr_req = 1'b0;
      rfm_pend = '0;
      run(200);
    end
  endtask

  initial begin
    int cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    trace = $test$plusargs("TRACE");
    now = 0;
    ctrl_enable = 1'b0;
    ctrl_sr_req = 1'b0;
    frame_sync = 1'b0;
    ref_done = 1'b0;
    rfm_pend = '0;
    close_max = 12;
    take_pct = 20;
    txs = 20;
    rfmsb = 12;
    set_phase(1560, 118, 2000, 4, 4, 1'b1, 1'b1);
    model_reset();
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    run(2);
    ctrl_enable = 1'b1;

    case (test_name)
      "debit": test_debit();
      "window": test_window();
      "fit": test_fit();
      "cap_frame": test_cap_frame();
      "sb0": test_sb0();
      "sr": test_sr();
      "rfm": test_rfm();
      "rfm_round": test_rfm_round();
      "rfm_taken": test_rfm_taken();
      "reset": test_reset();
      "overload": test_overload();
      "lower_cap": test_lower_cap();
      "hold": test_hold();
      default: test_random();
    endcase

    $display(
        "refab=%0d (in window %0d) refsb=%0d sre=%0d srx=%0d forced=%0d withdrawn=%0d resets=%0d",
        n_refab, n_window_ab, n_refsb, n_sre, n_srx, n_forced, n_withdraw, n_resets);
    $display("room checks %0d, window checks %0d, holds %0d over %0d cycles after %0d drain cycles",
             n_room_checks, n_window_checks, n_holds, n_held_cycles, n_drain_cycles);
    if (cap_track)
      $display(
          "debit down from above the cap %0d times, one step past it on the way %0d times",
          n_cap_settles,
          n_cap_steps
      );
    $display("forced refresh offered in %0d drain cycles", n_drain_forced);
    check(n_room_checks > 0 && n_window_checks > 0, "start-check figures never compared");
    if (test_name == "fit")
      $display(
          "fit probes: %0d issued with no cycle to spare, %0d let go one cycle late",
          n_probe_zero,
          n_probe_late
      );
    check(n_refab + n_refsb > 0, "no refresh issued");
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $error("test failed");
    end
    $finish;
  end

  initial begin
    #(WATCHDOG * 2.5);
    $display("TEST FAILED errors=%0d checks=%0d (watchdog)", errors + 1, checks);
    $error("watchdog");
    $finish;
  end

endmodule
