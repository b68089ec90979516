// Refresh and self-refresh requests of one subchannel
//
// Each rank keeps a signed debit that its own tREFI timer raises and every
// REFab or completed round of four REFsb pays back. We offer one request at a
// time to the scheduler: self-refresh entry and exit, forced refresh at the
// debit cap, REFab pulled in while a frame window still has tRFC1 left, and
// postponable REFsb (or REFab with SB_MODE 0) while the debit is positive.
// A request keeps its fields while it is valid, and a change of mind always
// passes through one cycle with valid low, so a done always belongs to the
// fields on the port. A rank held for a repair sequence gets only forced
// refresh from the quiesce on, with no SRE, and no request but an SRX from the
// closing of its banks, while its timer and debit go on. We export each rank's
// room below its cap and the cycles left in the frame window for the
// sequence's start check.

`include "sl_defs.vh"

module sl_ref (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,
    input wire ctrl_sr_req,
    input wire frame_sync,

    // Request towards the scheduler
    output wire                     m_ref_valid,
    output wire [`SL_DFI_CMD_W-1:0] m_ref_cmd,
    output wire                     m_ref_ab,
    output wire [   `SL_RANK_W-1:0] m_ref_rank,
    output wire [     `SL_BA_W-1:0] m_ref_ba,
    output wire                     m_ref_force,
    input  wire                     m_ref_done,

    // Row-hammer handshake, per {rank, ba}
    input  wire [`SL_NUM_SB-1:0] rfm_pend,
    output wire [`SL_NUM_SB-1:0] ref_soon,

    // Repair sequence: holds and start-check figures
    input  wire [               `SL_NUM_RANKS-1:0] quiesce_hold,
    input  wire [               `SL_NUM_RANKS-1:0] ref_hold,
    output wire [`SL_NUM_RANKS*`SL_REF_ROOM_W-1:0] m_ref_room,
    output wire [              `SL_REF_LEFT_W-1:0] m_win_left,

    // Configuration
    input wire [`SL_APB_DATA_W-1:0] cfg_ref_cfg,
    input wire [`SL_APB_DATA_W-1:0] cfg_ref_window,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim4,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim5,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim6,
    input wire [`SL_APB_DATA_W-1:0] cfg_map_cfg,

    output wire sr_active
);

  localparam NR = `SL_NUM_RANKS;
  localparam NBA = 1 << `SL_BA_W;
  localparam DW = `SL_DEBIT_W;
  localparam TW = `SL_T_LONG_W;

  localparam [1:0] SR_RUN = 2'd0;
  localparam [1:0] SR_IN = 2'd1;
  localparam [1:0] SR_EXIT = 2'd2;

  localparam signed [DW-1:0] DEBIT_ONE = 1;
  localparam [TW:0] FIT_LEAD = 3;
  localparam [TW-1:0] EXIT_LAST = 1;

  // ref_soon looks this many cycles beyond tRFMsb. An RFMsb that sl_rh offers
  // just before ref_soon rises still passes our output register, the one in
  // sl_rh, the scheduler's latch and offer registers and the closing of its
  // banks (WL, tWR and tRP after a last WR) before it starts.
  localparam [TW-1:0] SOON_LEAD = 40;
  localparam signed [DW-1:0] DEBIT_TOP = {1'b0, {(DW - 1) {1'b1}}};

  // Configuration fields
  wire                ref_en = cfg_ref_cfg[`SL_REF_CFG_EN];
  wire                sb_mode = cfg_ref_cfg[`SL_REF_CFG_SB_MODE];
  wire       [   3:0] debit_cap = cfg_ref_cfg[`SL_REF_CFG_DEBIT_CAP];
  wire       [   3:0] pullin = cfg_ref_cfg[`SL_REF_CFG_PULLIN];
  wire       [TW-1:0] window_len = cfg_ref_window[`SL_REF_WINDOW_LEN];
  wire       [TW-1:0] refi = cfg_tim6[`SL_TIM6_REFI];
  wire       [TW-1:0] rfc1 = cfg_tim5[`SL_TIM5_RFC1];
  wire       [TW-1:0] txs = cfg_tim5[`SL_TIM5_XS];
  wire       [TW-1:0] rfmsb = {{(TW - `SL_T_W) {1'b0}}, cfg_tim4[`SL_TIM4_RFMSB]};
  wire       [NR-1:0] rank_used = {cfg_map_cfg[`SL_MAP_CFG_RANK_EN], 1'b1};

  // Derived thresholds, registered off the compare paths
  reg signed [DW-1:0] cap_reg;
  reg signed [DW-1:0] cap_less1_reg;
  reg signed [DW-1:0] floor_reg;
  reg        [TW-1:0] refi_last_reg;
  reg        [TW-1:0] soon_from_reg;
  reg        [  TW:0] fit_from_reg;
  reg                 len_fits_reg;
  reg                 len_fits_edge_reg;

  // These follow the configuration every cycle, reset included, so they hold
  // valid values from the first cycle after reset and need no reset value.
  always @(posedge clk) begin
    // DEBIT_CAP 0 counts as 1
    cap_reg           <= (debit_cap == 4'd0) ? DEBIT_ONE : $signed({1'b0, debit_cap});
    cap_less1_reg     <= (debit_cap == 4'd0) ? {DW{1'b0}} : $signed({1'b0, debit_cap - 4'd1});
    floor_reg         <= -$signed({1'b0, pullin});
    refi_last_reg     <= (refi == {TW{1'b0}}) ? {TW{1'b0}} : refi - 1'b1;
    soon_from_reg     <= (refi > rfmsb + SOON_LEAD) ? refi - rfmsb - SOON_LEAD - 1'b1 : {TW{1'b0}};
    fit_from_reg      <= {1'b0, rfc1} + FIT_LEAD + 1'b1;
    len_fits_reg      <= ({1'b0, window_len} >= ({1'b0, rfc1} + FIT_LEAD));
    len_fits_edge_reg <= ({1'b0, window_len} + 1'b1 >= ({1'b0, rfc1} + FIT_LEAD));
  end

  // Frame window
  //
  // The window counts its cycles left down from LEN, from the cycle after the
  // edge. A REFab on the scheduler's row output in cycle c reaches the DFI two
  // edges later and fits while RFC1 is below the count of cycle c. A request
  // decided in cycle x leaves the row output in x + 2 at the latest, because
  // the scheduler only issues what was requested in the cycle before, so the
  // fit flag asks for RFC1 + 3 cycles left. In the edge cycle the count would
  // be LEN + 1.
  reg           frame_prev_reg;
  reg  [TW-1:0] window_left_reg;
  reg           fit_reg;
  wire          frame_edge = frame_sync & ~frame_prev_reg;
  wire          fit = frame_edge ? len_fits_edge_reg : fit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_prev_reg  <= 1'b0;
      window_left_reg <= {TW{1'b0}};
      fit_reg         <= 1'b0;
    end else begin
      frame_prev_reg <= frame_sync;
      if (frame_edge) begin
        window_left_reg <= window_len;
        fit_reg         <= len_fits_reg;
      end else begin
        if (window_left_reg != {TW{1'b0}}) window_left_reg <= window_left_reg - 1'b1;
        fit_reg <= ({1'b0, window_left_reg} >= fit_from_reg);
      end
    end
  end

  // Rank state
  reg signed [           DW-1:0] debit_reg     [0:NR-1];
  reg        [           TW-1:0] interval_reg  [0:NR-1];
  reg        [          NBA-1:0] round_reg     [0:NR-1];
  reg        [              1:0] sr_state_reg  [0:NR-1];
  reg        [           TW-1:0] exit_wait_reg [0:NR-1];

  // Request register
  reg                            req_valid_reg;
  reg        [`SL_DFI_CMD_W-1:0] req_cmd_reg;
  reg                            req_ab_reg;
  reg        [   `SL_RANK_W-1:0] req_rank_reg;
  reg        [     `SL_BA_W-1:0] req_ba_reg;
  reg                            req_force_reg;
  reg                            req_rfm_reg;
  reg                            last_rank_reg;
  reg        [        2*NBA-1:0] ref_soon_reg;
  reg                            sr_active_reg;

  // Per-rank view
  reg        [           NR-1:0] refreshing;
  reg        [           NR-1:0] at_cap;
  reg        [           NR-1:0] tick;
  reg        [           NR-1:0] pay;
  reg        [          NBA-1:0] soon_set      [0:NR-1];
  reg        [          NBA-1:0] rfm_set       [0:NR-1];
  reg        [          NBA-1:0] pend_set      [0:NR-1];
  reg        [     `SL_BA_W-1:0] sb_ba         [0:NR-1];

  // What each rank wants now
  reg        [           NR-1:0] want_valid;
  reg        [           NR-1:0] want_force;
  reg        [           NR-1:0] want_ab;
  reg        [           NR-1:0] want_rfm;
  reg        [`SL_DFI_CMD_W-1:0] want_cmd      [0:NR-1];
  reg        [     `SL_BA_W-1:0] want_ba       [0:NR-1];

  integer                        r;
  integer                        b;

  // A rank that has just taken a REFab is blocked for tRFC1, so it gets no
  // postponable request meanwhile. The scheduler works on one maintenance
  // request at a time, and one that waits out tRFC1 would hold up the other
  // rank and row-hammer work.
  reg        [           TW-1:0] rfc_wait_reg  [0:NR-1];
  reg        [           NR-1:0] rank_free;

  always @(posedge clk) begin
    for (r = 0; r < NR; r = r + 1) begin
      if (!rst_n) begin
        rfc_wait_reg[r] <= {TW{1'b0}};
      end else if (m_ref_done && (req_rank_reg == r[0]) && (req_cmd_reg == `SL_CMD_REF) &&
                   req_ab_reg) begin
        rfc_wait_reg[r] <= rfc1;
      end else if (rfc_wait_reg[r] != {TW{1'b0}}) begin
        rfc_wait_reg[r] <= rfc_wait_reg[r] - 1'b1;
      end
    end
  end

  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      refreshing[r] = rank_used[r] & ref_en & ctrl_enable & (sr_state_reg[r] == SR_RUN);
      at_cap[r] = (debit_reg[r] >= cap_reg);
      tick[r] = refreshing[r] & (interval_reg[r] >= refi_last_reg);
      rank_free[r] = (rfc_wait_reg[r] == {TW{1'b0}});

      // Groups whose REFsb could be forced within tRFMsb
      for (b = 0; b < NBA; b = b + 1) begin
        soon_set[r][b] = refreshing[r] & sb_mode & ~round_reg[r][b] &
                         (at_cap[r] | ((debit_reg[r] == cap_less1_reg) &
                                       (interval_reg[r] >= soon_from_reg)));
        // ref_soon_reg is what sl_rh sees, but it is a cycle behind the round
        // and the debit. We also require the current soon bit, so that a
        // group whose round was just paid gets no forced REFsb for an RFMsb.
        rfm_set[r][b] = ref_soon_reg[r*NBA+b] & soon_set[r][b] & rfm_pend[r*NBA+b];
        pend_set[r][b] = rfm_pend[r*NBA+b] & ~round_reg[r][b];
      end

      // Next REFsb of the round. A group with an RFMsb waiting goes first,
      // because its REFsb lowers the activation counts and may make the RFMsb
      // unnecessary, and one whose REFsb is due soon goes before that.
      sb_ba[r] = {`SL_BA_W{1'b0}};
      for (b = NBA - 1; b >= 0; b = b - 1) begin
        if (~round_reg[r][b]) sb_ba[r] = b[`SL_BA_W-1:0];
      end
      if (|pend_set[r]) begin
        for (b = NBA - 1; b >= 0; b = b - 1) begin
          if (pend_set[r][b]) sb_ba[r] = b[`SL_BA_W-1:0];
        end
      end
      if (|rfm_set[r]) begin
        for (b = NBA - 1; b >= 0; b = b - 1) begin
          if (rfm_set[r][b]) sb_ba[r] = b[`SL_BA_W-1:0];
        end
      end

      // Request of the rank
      want_valid[r] = 1'b1;
      want_force[r] = 1'b1;
      want_ab[r]    = 1'b0;
      want_rfm[r]   = 1'b0;
      want_cmd[r]   = `SL_CMD_REF;
      want_ba[r]    = {`SL_BA_W{1'b0}};
      if (ctrl_enable && (sr_state_reg[r] == SR_IN) && !ctrl_sr_req) begin
        want_cmd[r] = `SL_CMD_SRX;
      end else if (ctrl_enable && (sr_state_reg[r] == SR_RUN) && rank_used[r] && ctrl_sr_req &&
                   !quiesce_hold[r]) begin
        want_cmd[r] = `SL_CMD_SRE;
      end else if (refreshing[r] && at_cap[r]) begin
        want_ab[r] = ~sb_mode | fit;
        want_ba[r] = want_ab[r] ? {`SL_BA_W{1'b0}} : sb_ba[r];
      end else if (refreshing[r] && sb_mode && |rfm_set[r]) begin
        want_ba[r]  = sb_ba[r];
        want_rfm[r] = 1'b1;
      end else if (refreshing[r] && rank_free[r] && !quiesce_hold[r] && fit &&
                   (debit_reg[r] > floor_reg)) begin
        want_force[r] = 1'b0;
        want_ab[r]    = 1'b1;
      end else if (refreshing[r] && rank_free[r] && !quiesce_hold[r] &&
                   (debit_reg[r] >= DEBIT_ONE)) begin
        want_force[r] = 1'b0;
        want_ab[r]    = ~sb_mode;
        want_ba[r]    = sb_mode ? sb_ba[r] : {`SL_BA_W{1'b0}};
      end else begin
        want_valid[r] = 1'b0;
        want_force[r] = 1'b0;
      end

      // A rank whose banks a repair sequence has closed asks for nothing but
      // the exit from self-refresh. The sequence cannot start on a rank in
      // self-refresh, so holding the SRX back as well would keep both waiting
      // for good. Before the closing, while its queued requests drain, the
      // rank takes only forced refresh. Its postponable refresh and its SRE
      // wait for the end of the sequence, so they do not lengthen the drain.
      if (ref_hold[r] && (want_cmd[r] != `SL_CMD_SRX)) begin
        want_valid[r] = 1'b0;
        want_force[r] = 1'b0;
      end
    end
  end

  // Request choice
  //
  // A forced request stays until it is done or a hold of its rank withdraws
  // it. There are two other exceptions. A forced REFab that no longer fits in
  // its window gives way to the forced REFsb of the round. A REFsb forced
  // below the cap in place of an RFMsb is dropped once that RFMsb no longer
  // waits. A postponable request stays while its rank still wants exactly it
  // and no other rank has a forced request.
  wire cur_rank = req_rank_reg[0];
  wire other_forced = want_valid[~cur_rank] & want_force[~cur_rank];
  wire       cur_match = want_valid[cur_rank] & (want_cmd[cur_rank] == req_cmd_reg) &
                         (want_ab[cur_rank] == req_ab_reg) & (want_ba[cur_rank] == req_ba_reg);
  wire forced_ab_late = (req_cmd_reg == `SL_CMD_REF) & req_ab_reg & sb_mode & ~fit;

  // The scheduler may have taken the RFMsb just before ref_soon rose, and it
  // still issues it. rfm_pend then drops two cycles after the issue and we
  // withdraw the REFsb, which cannot start before tRFMsb has passed. Issuing
  // it after the RFMsb would pay for a refresh the debit does not owe yet.
  wire rfm_over = req_rfm_reg & ~at_cap[cur_rank] & ~rfm_pend[{cur_rank, req_ba_reg}];
  wire       keep = (~ref_hold[cur_rank] | (req_cmd_reg == `SL_CMD_SRX)) &
                    (~quiesce_hold[cur_rank] | (req_cmd_reg != `SL_CMD_SRE)) &
                    (req_force_reg ? ~forced_ab_late & ~rfm_over :
                                     (cur_match & (want_force[cur_rank] | ~other_forced)));
  wire prefer = ~last_rank_reg;
  wire any_forced = |(want_valid & want_force);
  wire       pick = any_forced ? ((want_valid[prefer] & want_force[prefer]) ? prefer : ~prefer) :
                                 (want_valid[prefer] ? prefer : ~prefer);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_cmd_reg   <= `SL_CMD_NOP;
      req_ab_reg    <= 1'b0;
      req_rank_reg  <= 1'b0;
      req_ba_reg    <= {`SL_BA_W{1'b0}};
      req_force_reg <= 1'b0;
      req_rfm_reg   <= 1'b0;
      last_rank_reg <= 1'b1;
    end else if (m_ref_done) begin
      req_valid_reg <= 1'b0;
      req_force_reg <= 1'b0;
      req_rfm_reg   <= 1'b0;
      last_rank_reg <= req_rank_reg[0];
    end else if (req_valid_reg) begin
      if (!keep) begin
        req_valid_reg <= 1'b0;
        req_force_reg <= 1'b0;
        req_rfm_reg   <= 1'b0;

        // A withdrawn REFsb counts as the rank's turn, so that the other rank
        // at its cap is not kept waiting behind a second one
        if (rfm_over) last_rank_reg <= req_rank_reg[0];
      end else begin
        if (want_force[cur_rank] && cur_match) req_force_reg <= 1'b1;

        // At the cap the REFsb is owed, whatever forced it
        req_rfm_reg <= (req_rfm_reg | (~req_force_reg & cur_match & want_rfm[cur_rank])) &
                       ~at_cap[cur_rank];
      end
    end else if (|want_valid) begin
      req_valid_reg <= 1'b1;
      req_cmd_reg   <= want_cmd[pick];
      req_ab_reg    <= want_ab[pick];
      req_rank_reg  <= pick;
      req_ba_reg    <= want_ba[pick];
      req_force_reg <= want_force[pick];
      req_rfm_reg   <= want_rfm[pick];
    end
  end

  // Debit, timer, round and self-refresh state per rank
  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      pay[r] = 1'b0;
      if (m_ref_done && (req_rank_reg == r[0]) && (req_cmd_reg == `SL_CMD_REF)) begin
        pay[r] = req_ab_reg | (&(round_reg[r] | (4'b0001 << req_ba_reg)));
      end
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < NR; r = r + 1) begin
      if (!rst_n) begin
        debit_reg[r]     <= {DW{1'b0}};
        interval_reg[r]  <= {TW{1'b0}};
        round_reg[r]     <= {NBA{1'b0}};
        sr_state_reg[r]  <= SR_RUN;
        exit_wait_reg[r] <= {TW{1'b0}};
      end else if (sr_state_reg[r] == SR_EXIT) begin
        // Refresh restarts afresh once tXS has passed after the SRX reached
        // the DFI, one cycle after its done
        if (exit_wait_reg[r] <= EXIT_LAST) begin
          sr_state_reg[r] <= SR_RUN;
          debit_reg[r]    <= {DW{1'b0}};
          interval_reg[r] <= {TW{1'b0}};
          round_reg[r]    <= {NBA{1'b0}};
        end else begin
          exit_wait_reg[r] <= exit_wait_reg[r] - 1'b1;
        end
      end else begin
        if (tick[r]) begin
          interval_reg[r] <= {TW{1'b0}};
        end else if (refreshing[r]) begin
          interval_reg[r] <= interval_reg[r] + 1'b1;
        end

        // A payment at the floor is lost, a tick at the top too
        if (tick[r] && (!pay[r] || (debit_reg[r] <= floor_reg)) && (debit_reg[r] != DEBIT_TOP)) begin
          debit_reg[r] <= debit_reg[r] + DEBIT_ONE;
        end else if (pay[r] && !tick[r] && (debit_reg[r] > floor_reg)) begin
          debit_reg[r] <= debit_reg[r] - DEBIT_ONE;
        end

        if (m_ref_done && (req_rank_reg == r[0])) begin
          if ((req_cmd_reg == `SL_CMD_REF) && !req_ab_reg) begin
            round_reg[r] <= pay[r] ? {NBA{1'b0}} : (round_reg[r] | (4'b0001 << req_ba_reg));
          end
          if (req_cmd_reg == `SL_CMD_SRE) sr_state_reg[r] <= SR_IN;
          if (req_cmd_reg == `SL_CMD_SRX) begin
            sr_state_reg[r]  <= SR_EXIT;
            exit_wait_reg[r] <= txs;
          end
        end
      end
    end
  end

  // Start-check figures: the cycles left before the debit reaches its cap,
  // (cap - debit) * tREFI less the cycles since the last timer step, less
  // ROOM_MARGIN, and 0 below that
  //
  // The room takes three stages: the difference with this cycle's tick
  // counted in, the multiply, and the subtraction. ROOM_MARGIN covers the
  // stages, the repair unit's registered compare, the sequence's start and the
  // release of the hold after its done, so a sequence that fits the room is
  // released before the debit reaches the cap.
  localparam RW = `SL_REF_ROOM_W;
  localparam [TW:0] ROOM_MARGIN = 32;

  reg        [DW-1:0] room_intervals_reg[0:NR-1];
  reg        [TW-1:0] room_elapsed_reg  [0:NR-1];
  reg        [TW-1:0] refi_unit_reg;
  reg        [RW-1:0] room_full_reg     [0:NR-1];
  reg        [  TW:0] room_lag_reg      [0:NR-1];
  reg        [RW-1:0] room_reg          [0:NR-1];
  reg signed [  DW:0] room_ahead        [0:NR-1];
  reg signed [  DW:0] room_left         [0:NR-1];

  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      room_ahead[r] = $signed({debit_reg[r][DW-1], debit_reg[r]}) + $signed({{DW{1'b0}}, tick[r]});
      room_left[r]  = $signed({cap_reg[DW-1], cap_reg}) - room_ahead[r];
    end
  end

  always @(posedge clk) begin
    refi_unit_reg <= (refi == {TW{1'b0}}) ? {{(TW - 1) {1'b0}}, 1'b1} : refi;
    for (r = 0; r < NR; r = r + 1) begin
      if (!rst_n) begin
        room_intervals_reg[r] <= {DW{1'b0}};
        room_elapsed_reg[r]   <= {TW{1'b0}};
        room_full_reg[r]      <= {RW{1'b0}};
        room_lag_reg[r]       <= {(TW + 1) {1'b0}};
        room_reg[r]           <= {RW{1'b0}};
      end else begin
        room_intervals_reg[r] <= (room_left[r] > 0) ? room_left[r][DW-1:0] : {DW{1'b0}};
        room_elapsed_reg[r] <= tick[r] ? {TW{1'b0}} : interval_reg[r];
        room_full_reg[r] <= room_intervals_reg[r] * refi_unit_reg;
        room_lag_reg[r] <= {1'b0, room_elapsed_reg[r]} + ROOM_MARGIN;
        room_reg[r]           <= (room_full_reg[r] > {{(RW - TW - 1) {1'b0}}, room_lag_reg[r]}) ?
            room_full_reg[r] - {{(RW - TW - 1) {1'b0}}, room_lag_reg[r]} : {RW{1'b0}};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_room
      assign m_ref_room[g*RW+:RW] = room_reg[g];
    end
  endgenerate

  assign m_win_left = window_left_reg;

  // Outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_soon_reg  <= {2 * NBA{1'b0}};
      sr_active_reg <= 1'b0;
    end else begin
      ref_soon_reg <= {soon_set[1], soon_set[0]};
      sr_active_reg <= ((sr_state_reg[0] == SR_IN) | ~rank_used[0]) &
                       ((sr_state_reg[1] == SR_IN) | ~rank_used[1]);
    end
  end

  assign m_ref_valid = req_valid_reg;
  assign m_ref_cmd   = req_cmd_reg;
  assign m_ref_ab    = req_ab_reg;
  assign m_ref_rank  = req_rank_reg;
  assign m_ref_ba    = req_ba_reg;
  assign m_ref_force = req_force_reg;
  assign ref_soon    = ref_soon_reg;
  assign sr_active   = sr_active_reg;

  wire unused_cfg = &{1'b0, cfg_ref_cfg[31:12], cfg_ref_cfg[3:2], cfg_ref_window[31:16],
                      cfg_tim4[23:0], cfg_tim6[31:16], cfg_map_cfg[31:9], cfg_map_cfg[7:0]};

endmodule
