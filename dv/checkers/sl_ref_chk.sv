// Refresh request checker
`include "sl_defs.vh"

module sl_ref_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        m_ref_valid,
    input logic [   `SL_DFI_CMD_W-1:0] m_ref_cmd,
    input logic                        m_ref_ab,
    input logic [      `SL_RANK_W-1:0] m_ref_rank,
    input logic [        `SL_BA_W-1:0] m_ref_ba,
    input logic                        m_ref_force,
    input logic                        m_ref_done,
    input logic                        sb_mode,
    input logic                        fit,
    input logic [     `SL_DEBIT_W-1:0] debit0,
    input logic [     `SL_DEBIT_W-1:0] debit1,
    input logic [     `SL_DEBIT_W-1:0] floor_level,
    input logic [                 1:0] sr_state0,
    input logic [                 1:0] sr_state1,
    input logic [   `SL_NUM_RANKS-1:0] rank_used,
    input logic                        sr_active,
    input logic [     `SL_DEBIT_W-1:0] cap_level,
    input logic [   `SL_NUM_RANKS-1:0] refreshing,
    input logic [    `SL_T_LONG_W-1:0] window_left,
    input logic [    `SL_T_LONG_W-1:0] rfc1,
    input logic [    `SL_T_LONG_W-1:0] refi_level,
    input logic [   `SL_NUM_RANKS-1:0] quiesce_hold,
    input logic [   `SL_NUM_RANKS-1:0] ref_hold,
    input logic [      `SL_NUM_SB-1:0] rfm_pend,
    input logic [      `SL_NUM_SB-1:0] soon,
    input logic [6*`SL_APB_DATA_W-1:0] settings
);

  localparam logic [1:0] SR_RUN = 2'd0;
  localparam logic [1:0] SR_IN = 2'd1;
  localparam logic [1:0] SR_EXIT = 2'd2;

  wire  [                                1:0] rank_state = m_ref_rank ? sr_state1 : sr_state0;
  wire                                        forced_ab = (m_ref_cmd == `SL_CMD_REF) && m_ref_ab;

  // Values of the previous cycle, compared only once reset was high in that cycle
  logic                                       rst_n_prev;
  logic                                       valid_prev;
  logic                                       fit_prev;
  logic [`SL_DFI_CMD_W+`SL_RANK_W+`SL_BA_W:0] fields_prev;
  wire  [`SL_DFI_CMD_W+`SL_RANK_W+`SL_BA_W:0] fields = {m_ref_cmd, m_ref_ab, m_ref_rank, m_ref_ba};
  always_ff @(posedge clk) begin
    rst_n_prev  <= rst_n;
    valid_prev  <= m_ref_valid;
    fit_prev    <= fit;
    fields_prev <= fields;
  end

  // A hold withdraws a request of its rank: an SRE or a postponable refresh
  // from the quiesce, any but an SRX from the closing of its banks
  logic [`SL_NUM_RANKS-1:0] quiesce_hold_q;
  logic [`SL_NUM_RANKS-1:0] ref_hold_q;
  always_ff @(posedge clk) begin
    quiesce_hold_q <= quiesce_hold;
    ref_hold_q     <= ref_hold;
  end
  wire held_now = (ref_hold[m_ref_rank] && (m_ref_cmd != `SL_CMD_SRX)) ||
      (quiesce_hold[m_ref_rank] && (m_ref_cmd == `SL_CMD_SRE));

  // A REFsb forced below the cap in place of an RFMsb, from its first forced
  // cycle to its done, its withdrawal or the debit reaching the cap
  logic [`SL_NUM_SB-1:0] rfm_soon_prev;
  logic [`SL_NUM_RANKS-1:0] full_prev;
  logic [`SL_NUM_RANKS-1:0] full_now;
  logic forced_q;
  logic in_place_q;
  wire [`SL_RANK_W+`SL_BA_W-1:0] group = {m_ref_rank, m_ref_ba};
  wire refsb_forced = m_ref_valid && m_ref_force && (m_ref_cmd == `SL_CMD_REF) && !m_ref_ab;
  wire in_place_start = rst_n_prev && refsb_forced && !forced_q && !full_prev[m_ref_rank];
  wire in_place = in_place_start || in_place_q;
  wire rfm_over = refsb_forced && in_place && !full_now[m_ref_rank] && !rfm_pend[group];

  a_held_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && m_ref_valid && ref_hold_q[m_ref_rank] |-> m_ref_cmd == `SL_CMD_SRX)
  else $error("sl_ref: request to rank %0d after its banks were closed for a repair", m_ref_rank);
  a_quiesced_forced_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && m_ref_valid && quiesce_hold_q[m_ref_rank] |->
      m_ref_force && (m_ref_cmd != `SL_CMD_SRE))
  else $error("sl_ref: SRE or postponable request to rank %0d after its quiesce", m_ref_rank);

  // Handshake
  a_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_prev && valid_prev |-> fields == fields_prev);
  a_force_no_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_valid && m_ref_force && !m_ref_done |=> !m_ref_valid || m_ref_force);
  a_forced_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_valid && m_ref_force && !m_ref_done && !forced_ab && !held_now && !rfm_over |=>
      m_ref_valid);
  a_forced_ab_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_valid && m_ref_force && !m_ref_done && forced_ab && !held_now |=>
      m_ref_valid || (sb_mode && !fit_prev));
  a_gap_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_ref_done |=> !m_ref_valid);
  a_done_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_prev && m_ref_done |-> valid_prev);

  // Request contents
  a_cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_valid |-> (m_ref_cmd == `SL_CMD_REF) || (m_ref_cmd == `SL_CMD_SRE) ||
      (m_ref_cmd == `SL_CMD_SRX));
  a_sr_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_valid && (m_ref_cmd != `SL_CMD_REF) |-> m_ref_force && !m_ref_ab && (m_ref_ba == 0));
  a_ab_no_ba :
  assert property (@(posedge clk) disable iff (!rst_n) m_ref_valid && m_ref_ab |-> m_ref_ba == 0);
  a_ab_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && m_ref_valid && forced_ab && sb_mode && !valid_prev |-> fit_prev);

  // Window bound. The done cycle is the one in which the scheduler's row output
  // carries the command, and the DFI takes it two edges later, so a REFab whose
  // tRFC1 ends inside the window leaves more than RFC1 cycles on the counter.
  a_refab_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_done && (m_ref_cmd == `SL_CMD_REF) && m_ref_ab && sb_mode |-> window_left > rfc1)
  else $error("sl_ref: REFab with %0d window cycles left, RFC1 %0d", window_left, rfc1);

  // Self-refresh state
  a_ref_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_valid && (m_ref_cmd == `SL_CMD_REF) |-> rank_state == SR_RUN);
  a_sre_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_valid && (m_ref_cmd == `SL_CMD_SRE) |-> rank_state == SR_RUN);
  a_srx_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_valid && (m_ref_cmd == `SL_CMD_SRX) |-> rank_state == SR_IN);
  logic signed [`SL_DEBIT_W-1:0] d0, d1, d0_prev, d1_prev, floor_prev;
  logic [1:0] state0_prev, state1_prev;
  logic all_in_prev;
  assign d0 = debit0;
  assign d1 = debit1;
  always_ff @(posedge clk) begin
    d0_prev     <= debit0;
    d1_prev     <= debit1;
    floor_prev  <= floor_level;
    state0_prev <= sr_state0;
    state1_prev <= sr_state1;
    all_in_prev <= (sr_state0 == SR_IN) && (!rank_used[1] || (sr_state1 == SR_IN));
  end

  a_sr_active :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_prev || (sr_active == all_in_prev));

  // The debit moves by one at a time, a payment never takes it below the
  // floor, and it jumps only when refresh restarts after self-refresh
  a_debit0_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && (state0_prev != SR_EXIT) && (d0 < d0_prev) |-> (d0 == d0_prev - 1) && (d0 >= floor_prev));
  a_debit1_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && (state1_prev != SR_EXIT) && (d1 < d1_prev) |-> (d1 == d1_prev - 1) && (d1 >= floor_prev));
  a_debit0_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && (state0_prev != SR_EXIT) && (d0 > d0_prev) |-> d0 == d0_prev + 1);
  a_debit1_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && (state1_prev != SR_EXIT) && (d1 > d1_prev) |-> d1 == d1_prev + 1);

  // At the cap the request is forced: a rank that refreshes with its debit at
  // the cap for three cycles without a done has had a forced request offered
  // in one of the last two. The one gap is the cycle in which a forced REFab
  // that no longer fits gives way to the forced REFsb. A rank whose banks a
  // repair sequence has closed is left out, from the closing to the end of the
  // sequence, since the rule withholds its refresh there. Through the drain
  // before it the check holds as usual.
  logic signed [`SL_DEBIT_W-1:0] cap_signed;
  logic [1:0] at_cap;
  logic [1:0] at_cap_q;
  logic [1:0] at_cap_qq;
  logic done_q;
  logic done_qq;
  logic [1:0] age;
  assign cap_signed = cap_level;
  assign at_cap = refreshing & ~ref_hold & {d1 >= cap_signed, d0 >= cap_signed};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_cap_q  <= 2'b00;
      at_cap_qq <= 2'b00;
      done_q    <= 1'b0;
      done_qq   <= 1'b0;
      forced_q  <= 1'b0;
      age       <= 2'd0;
    end else begin
      at_cap_q  <= at_cap;
      at_cap_qq <= at_cap_q;
      done_q    <= m_ref_done;
      done_qq   <= done_q;
      forced_q  <= m_ref_valid && m_ref_force;
      if (age != 2'd3) age <= age + 2'd1;
    end
  end

  a_forced_at_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (age == 2'd3) && |(at_cap & at_cap_q & at_cap_qq) && !done_q && !done_qq |->
      (m_ref_valid && m_ref_force) || forced_q)
  else $error("sl_ref: a rank at its debit cap has no forced request");

  // A REFsb forced below the cap goes in place of an RFMsb, so in the cycle
  // of the decision its group had an RFMsb waiting and was due soon in that
  // very cycle. A stale soon bit after the round's payment does not count.
  assign full_now = {d1 >= cap_signed, d0 >= cap_signed};
  always_ff @(posedge clk) begin
    rfm_soon_prev <= rfm_pend & soon;
    full_prev     <= full_now;
    if (!rst_n) in_place_q <= 1'b0;
    else in_place_q <= refsb_forced && !m_ref_done && in_place && !full_now[m_ref_rank];
  end

  a_refsb_for_rfm :
  assert property (@(posedge clk) disable iff (!rst_n) in_place_start |-> rfm_soon_prev[group])
  else $error("sl_ref: REFsb of group %0d forced below the cap, no RFMsb due soon", group);

  // The scheduler can still issue an RFMsb it took just before the group
  // became due soon. Once that RFMsb no longer waits, the REFsb in its place
  // is withdrawn in the next cycle, so it cannot issue below the cap after it.
  a_refsb_rfm_over :
  assert property (@(posedge clk) disable iff (!rst_n) rfm_over && !m_ref_done |=> !m_ref_valid)
  else $error("sl_ref: REFsb of group %0d kept below the cap after its RFMsb", group);

  // Debit cap. It holds while the scheduler answers every forced request
  // within a latency that tREFI covers eight times (a round of four forced
  // REFsb on each rank), repair holds included. We stand the check down until
  // reset once a forced request has waited longer than that. A new setting,
  // such as a lowered cap, is not a fault either, so the check of a rank waits
  // until its debit is at or under the cap it gives. A debit that comes down
  // to the cap from above may then take one more step, because its next round
  // starts at any phase of the timer, and it is held to the cap from the time
  // it is below it. The cap at the top of the debit loses ticks and is left
  // out.
  localparam int WAIT_W = `SL_T_LONG_W + 4;
  logic [`SL_T_LONG_W-1:0] forced_wait;
  logic [`SL_T_LONG_W-1:0] forced_wait_max;
  logic [`SL_T_LONG_W-1:0] wait_worst;
  logic [1:0] settled;
  logic [1:0] below;
  logic signed [`SL_DEBIT_W-1:0] cap_next;
  logic cap_armed;
  logic [6*`SL_APB_DATA_W-1:0] settings_q;
  logic signed [`SL_DEBIT_W-1:0] debit_top;
  assign debit_top = {1'b0, {(`SL_DEBIT_W - 1) {1'b1}}};
  assign wait_worst = (forced_wait > forced_wait_max) ? forced_wait : forced_wait_max;
  assign cap_next = cap_signed + `SL_DEBIT_W'(1);
  assign cap_armed = (cap_signed != debit_top) &&
      ((WAIT_W'(wait_worst) << 3) + WAIT_W'(32) < WAIT_W'(refi_level));

  always_ff @(posedge clk) begin
    settings_q <= settings;
    if (!rst_n) begin
      forced_wait     <= '0;
      forced_wait_max <= '0;
      settled         <= 2'b11;
      below           <= 2'b11;
    end else begin
      if (!(m_ref_valid && m_ref_force) || m_ref_done) forced_wait <= '0;
      else if (forced_wait != '1) forced_wait <= forced_wait + 1'b1;
      forced_wait_max <= wait_worst;
      if (settings != settings_q) begin
        settled <= 2'b00;
        below   <= 2'b00;
      end else begin
        settled <= settled | {d1 <= cap_signed, d0 <= cap_signed};
        below   <= below | {d1 < cap_signed, d0 < cap_signed};
      end
    end
  end

  a_debit0_cap :
  assert property (@(posedge clk) disable iff (!rst_n) cap_armed && settled[0] |->
                                                  d0 <= (below[0] ? cap_signed : cap_next))
  else $error("sl_ref: rank 0 debit %0d above its cap %0d", d0, cap_signed);
  a_debit1_cap :
  assert property (@(posedge clk) disable iff (!rst_n) cap_armed && settled[1] |->
                                                  d1 <= (below[1] ? cap_signed : cap_next))
  else $error("sl_ref: rank 1 debit %0d above its cap %0d", d1, cap_signed);

  // Forced refreshes served, counted for the top-level testbench. A request is counted at its
  // done when it was forced in the cycle before, so a forced REFab dropped at the window's end is
  // not counted. The counts run across resets.
  logic force_prev;
  always_ff @(posedge clk) force_prev <= m_ref_force;

  wire forced_done = rst_n && rst_n_prev && m_ref_done && valid_prev && force_prev &&
      (fields_prev[`SL_DFI_CMD_W+`SL_RANK_W+`SL_BA_W:`SL_RANK_W+`SL_BA_W+1] == `SL_CMD_REF);
  wire done_ab = fields_prev[`SL_RANK_W+`SL_BA_W];
  int unsigned forced_refab_count = 0;
  int unsigned forced_refsb_count = 0;
  always @(posedge clk) begin
    if (forced_done && done_ab) forced_refab_count <= forced_refab_count + 1;
    if (forced_done && !done_ab) forced_refsb_count <= forced_refsb_count + 1;
  end

endmodule
