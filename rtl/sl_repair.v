// Repair and sparing unit of the channel
//
// Decode events are tracked per row, bank and device, and candidates turn into
// PPR or sparing requests in a 4-entry FIFO, beside the software requests. One
// request runs at a time: a sparing copies the whole bank into the lenders'
// reserve rows, and a PPR copies its row to a staging row, has sl_init run the
// step table on the quiet rank and copies the row back. The redirect and lock
// state leaves in registers and is applied by the arbiter at the grant.

`include "sl_defs.vh"

module sl_repair (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,

    // Decode events from reliability
    input wire                     s_event_valid,
    input wire [`SL_ECC_RES_W-1:0] s_event_type,
    // The requester does not change how an event counts
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `SL_PORT_W-1:0] s_event_port,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     s_event_sc,
    input wire                     s_event_final,
    input wire [   `SL_FOLD_W-1:0] s_event_fold,
    input wire [`SL_REP_DEV_W-1:0] s_event_dev,

    // Copy reads towards the arbiter
    output wire                                m_copy_valid,
    input  wire                                m_copy_ready,
    output wire                                m_copy_sc,
    output wire [              `SL_BANK_W-1:0] m_copy_bank,
    output wire [               `SL_ROW_W-1:0] m_copy_row,
    output wire [               `SL_COL_W-1:0] m_copy_col,
    output wire [           `SL_REP_WIN_W-1:0] m_copy_slot,
    output wire [  `SL_REP_WIN*`SL_BANK_W-1:0] m_copy_dst_bank,
    output wire [   `SL_REP_WIN*`SL_ROW_W-1:0] m_copy_dst_row,
    output wire [   `SL_REP_WIN*`SL_COL_W-1:0] m_copy_dst_col,
    input  wire [              `SL_NUM_SC-1:0] s_copy_done,
    input  wire [`SL_NUM_SC*`SL_REP_WIN_W-1:0] s_copy_done_slot,

    // Redirect and lock state
    output reg  [               `SL_REP_RANKS-1:0] m_spare_valid,
    output wire [`SL_REP_RANKS*`SL_REP_BANK_W-1:0] m_spare_bank,
    output reg                                     m_spare_busy,
    output reg  [              `SL_REP_RANK_W-1:0] m_spare_sel,
    output wire [                   `SL_ROW_W-1:0] m_copy_next_row,
    output wire [                   `SL_COL_W-1:0] m_copy_next_col,
    output reg                                     m_redir_valid,
    output reg                                     m_redir_sc,
    output reg  [                  `SL_BANK_W-1:0] m_redir_bank,
    output reg  [                   `SL_ROW_W-1:0] m_redir_row,
    output reg  [             `SL_REP_PHASE_W-1:0] m_redir_phase,
    output reg  [                  `SL_BANK_W-1:0] m_redir_dst_bank,
    output reg  [                   `SL_ROW_W-1:0] m_redir_dst_row,
    output wire [                 `SL_REP_WIN-1:0] m_lock_valid,
    output wire [                 `SL_REP_WIN-1:0] m_lock_sc,
    output wire [      `SL_REP_WIN*`SL_BANK_W-1:0] m_lock_bank,
    output wire [       `SL_REP_WIN*`SL_ROW_W-1:0] m_lock_row,
    output wire [       `SL_REP_WIN*`SL_COL_W-1:0] m_lock_col,

    // PPR sequence through sl_init
    output reg                  m_ppr_hold,
    output reg                  m_ppr_start,
    output reg                  m_ppr_sc,
    output reg                  m_ppr_rank,
    output reg  [ `SL_BG_W-1:0] m_ppr_bg,
    output reg  [ `SL_BA_W-1:0] m_ppr_ba,
    output reg  [`SL_ROW_W-1:0] m_ppr_row,
    input  wire                 s_ppr_quiet,
    input  wire                 s_ppr_done,

    // Refresh room and frame window, {sc, rank} and sc order
    input wire [`SL_REP_RANKS*`SL_REF_ROOM_W-1:0] s_ref_room,
    input wire [   `SL_NUM_SC*`SL_REF_LEFT_W-1:0] s_win_left,

    // Configuration
    input wire [   `SL_APB_DATA_W-1:0] cfg_map_cfg,
    // Only the window length is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `SL_APB_DATA_W-1:0] cfg_ref_window,
    input wire [   `SL_APB_DATA_W-1:0] cfg_rep_cfg,
    input wire [   `SL_APB_DATA_W-1:0] cfg_rep_pace,
    input wire [   `SL_APB_DATA_W-1:0] cfg_ppr_cfg,
    input wire [16*`SL_APB_DATA_W-1:0] cfg_ppr_step,
    input wire [   `SL_APB_DATA_W-1:0] req_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   `SL_APB_DATA_W-1:0] cfg_rep_thresh,
    input wire                         req_valid,
    input wire                         spare_wr,
    input wire                         ppr_res_wr,
    input wire [   `SL_APB_DATA_W-1:0] wr_data,
    input wire [                  3:0] wr_strb,

    // Register read values
    output wire [   `SL_APB_DATA_W-1:0] rep_status,
    output wire [   `SL_APB_DATA_W-1:0] rep_current,
    output reg  [   `SL_APB_DATA_W-1:0] rep_result,
    output wire [   `SL_APB_DATA_W-1:0] rep_cand_row,
    output wire [   `SL_APB_DATA_W-1:0] rep_cand_bank,
    output wire [   `SL_APB_DATA_W-1:0] rep_dev_fail,
    output wire [   `SL_APB_DATA_W-1:0] rep_spare,
    output reg  [   `SL_APB_DATA_W-1:0] ppr_res,
    output reg  [   `SL_APB_DATA_W-1:0] ppr_len,
    output reg  [   `SL_APB_DATA_W-1:0] rep_drops,
    input  wire [`SL_REP_TAB_IDX_W-1:0] tab_idx,
    output wire [   `SL_APB_DATA_W-1:0] tab_data,

    // Events
    output wire ev_row,
    output wire ev_bank,
    output wire ev_dev,
    output reg  ev_done,
    output reg  ev_refused,
    output reg  ev_drop
);

  localparam LW = `SL_REP_LOC_W;
  localparam RW = `SL_ROW_W;
  localparam BW = `SL_BANK_W;
  localparam SW = `SL_REP_BANK_W;
  localparam DEPTH = `SL_REP_FIFO_DEPTH;
  localparam FW = `SL_REP_FIFO_CNT_W;
  localparam QW = LW + 2;
  localparam LENW = `SL_PPR_LEN_W;

  // The map is written only while the controller is disabled, so a register of
  // it keeps the input delay off the request checks
  reg [`SL_APB_DATA_W-1:0] map_cfg_reg;

  always @(posedge clk) begin
    if (!rst_n) map_cfg_reg <= {`SL_APB_DATA_W{1'b0}};
    else map_cfg_reg <= cfg_map_cfg;
  end

  // Request FIFO {auto, kind, loc}
  reg  [QW-1:0] fifo_reg                                                           [0:DEPTH-1];
  reg  [FW-1:0] fifo_count_reg;
  reg  [   1:0] fifo_rd_reg;
  reg  [   1:0] fifo_wr_reg;

  // The tracker's request enters the FIFO a cycle after its decision, from
  // registers, because that decision ends a long path. Its place is counted
  // from the decision on, and a software request of the cycle it enters goes
  // ahead of it, as in any cycle with both.
  reg           auto_valid_reg;
  reg           auto_kind_reg;
  reg  [LW-1:0] auto_loc_reg;

  wire [  FW:0] fifo_taken = {1'b0, fifo_count_reg} + {{FW{1'b0}}, auto_valid_reg};
  wire          sw_push = req_valid && (fifo_taken < DEPTH);
  wire          sw_drop = req_valid && !sw_push;
  wire          fifo_room = (fifo_taken + {{FW{1'b0}}, sw_push}) < DEPTH;

  wire          auto_valid;
  wire          auto_kind;
  wire [LW-1:0] auto_loc;
  wire          auto_drop;

  // Row, bank and device tracking
  wire          clear_row;
  wire          clear_bank;
  reg  [LW-1:0] cur_loc_reg;

  sl_repair_track u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_event_valid (s_event_valid),
      .s_event_type  (s_event_type),
      .s_event_sc    (s_event_sc),
      .s_event_final (s_event_final),
      .s_event_fold  (s_event_fold),
      .s_event_dev   (s_event_dev),
      .cfg_ppr_en    (cfg_rep_cfg[`SL_REP_CFG_PPR_EN]),
      .cfg_spare_en  (cfg_rep_cfg[`SL_REP_CFG_SPARE_EN]),
      .cfg_thresh    (cfg_rep_thresh),
      .ppr_res       (ppr_res),
      .fifo_room     (fifo_room),
      .auto_valid    (auto_valid),
      .auto_kind     (auto_kind),
      .auto_loc      (auto_loc),
      .auto_drop     (auto_drop),
      .clear_row     (clear_row),
      .clear_loc     (cur_loc_reg),
      .clear_bank    (clear_bank),
      .clear_bank_idx(cur_loc_reg[LW-1:RW]),
      .ev_row        (ev_row),
      .ev_bank       (ev_bank),
      .ev_dev        (ev_dev),
      .cand_row      (rep_cand_row),
      .cand_bank     (rep_cand_bank),
      .dev_fail      (rep_dev_fail),
      .tab_idx       (tab_idx),
      .tab_data      (tab_data)
  );

  // Head of the FIFO
  wire [QW-1:0] head = fifo_reg[fifo_rd_reg];
  wire head_auto = head[QW-1];
  wire head_kind = head[QW-2];
  wire [LW-1:0] head_loc = head[LW-1:0];
  wire head_sc = head_loc[`SL_REP_LOC_SC];
  wire head_rank = head_loc[`SL_REP_LOC_RANK];
  wire [`SL_BG_W-1:0] head_bg = head_loc[`SL_REP_LOC_BG];
  wire [`SL_BA_W-1:0] head_ba = head_loc[`SL_REP_LOC_BA];
  wire [RW-1:0] head_row = head_loc[`SL_REP_LOC_ROW];
  wire [`SL_REP_RANK_W-1:0] head_sel = {head_sc, head_rank};
  wire [SW-1:0] head_bank = {head_bg, head_ba};

  wire head_reserve_on;
  wire [SW-1:0] head_idx;
  wire [RW-1:0] head_spare_row;
  wire head_in_reserve;
  wire [RW-1:0] head_base;

  sl_repair_spare u_spare (
      .row        (head_row),
      .cfg_map_cfg(map_cfg_reg),
      .reserve_on (head_reserve_on),
      .spare_idx  (head_idx),
      .spare_row  (head_spare_row),
      .in_reserve (head_in_reserve),
      .base       (head_base)
  );

  wire [4:0] row_bits = map_cfg_reg[`SL_MAP_CFG_ROW_BITS];
  wire row_fits = ((head_row >> row_bits) == {RW{1'b0}});
  wire rank_fits = !head_rank || map_cfg_reg[`SL_MAP_CFG_RANK_EN];
  wire [4:0] head_res_bit = {head_sc, head_rank, head_bg};
  wire [SW-1:0] staging_bank = head_idx + {{(SW - 1) {1'b0}}, (head_idx >= head_bank)};

  // PPR length, sum of WAIT + 1 over the steps in use: the masked waits are
  // registered, then added in a three-stage tree
  wire [3:0] steps_field = cfg_ppr_cfg[`SL_PPR_CFG_STEPS];
  wire [3:0] steps_in = (steps_field > `SL_PPR_STEPS) ? `SL_PPR_STEPS : steps_field;
  reg [LENW-1:0] term_reg[0:`SL_PPR_STEPS-1];
  reg [LENW:0] pair_reg[0:3];
  reg [LENW+1:0] half_reg[0:1];
  reg [3:0] steps_reg[0:2];
  integer p;

  wire [LENW+2:0] len_sum = {1'b0, half_reg[0]} + {1'b0, half_reg[1]} +
      {{(LENW - 1) {1'b0}}, steps_reg[2]};
  reg [LENW+2:0] len_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (p = 0; p < `SL_PPR_STEPS; p = p + 1) term_reg[p] <= {LENW{1'b0}};
      for (p = 0; p < 4; p = p + 1) pair_reg[p] <= {(LENW + 1) {1'b0}};
      half_reg[0] <= {(LENW + 2) {1'b0}};
      half_reg[1] <= {(LENW + 2) {1'b0}};
      for (p = 0; p < 3; p = p + 1) steps_reg[p] <= 4'd0;
      len_sum_reg <= {(LENW + 3) {1'b0}};
      ppr_len <= {LENW{1'b0}};
    end else begin
      for (p = 0; p < `SL_PPR_STEPS; p = p + 1) begin
        term_reg[p] <= ({28'd0, steps_in} > p) ? cfg_ppr_step[(2*p+1)*`SL_APB_DATA_W+:LENW] : {LENW{1'b0}};
      end
      for (p = 0; p < 4; p = p + 1) begin
        pair_reg[p] <= {1'b0, term_reg[2*p]} + {1'b0, term_reg[2*p+1]};
      end
      half_reg[0]  <= {1'b0, pair_reg[0]} + {1'b0, pair_reg[1]};
      half_reg[1]  <= {1'b0, pair_reg[2]} + {1'b0, pair_reg[3]};
      steps_reg[0] <= steps_in;
      steps_reg[1] <= steps_reg[0];
      steps_reg[2] <= steps_reg[1];
      len_sum_reg  <= len_sum;
      ppr_len      <= (len_sum_reg[LENW+2:LENW] != 3'd0) ? {LENW{1'b1}} : len_sum_reg[LENW-1:0];
    end
  end

  // Checks of the head
  wire [LENW:0] len_slack = {1'b0, ppr_len} + `SL_PPR_SLACK;
  reg window_short;

  always @(posedge clk) begin
    if (!rst_n) window_short <= 1'b0;
    else
      window_short <= ({{(LENW + 1 - `SL_REF_LEFT_W) {1'b0}}, cfg_ref_window[`SL_REF_WINDOW_LEN]} < len_slack);
  end

  reg [`SL_REP_OUT_W-1:0] refuse;

  always @* begin
    refuse = `SL_REP_OUT_DONE;
    if (!head_reserve_on) refuse = `SL_REP_OUT_NO_RESERVE;
    else if (!rank_fits || ((head_kind == `SL_REP_KIND_PPR) && (!row_fits || head_in_reserve)))
      refuse = `SL_REP_OUT_RANGE;
    else if (head_kind == `SL_REP_KIND_SPARE) begin
      if (m_spare_valid[head_sel]) refuse = `SL_REP_OUT_RANK_TAKEN;
    end else if (m_spare_valid[head_sel]) refuse = `SL_REP_OUT_SPARED_RANK;
    else if (!ppr_res[head_res_bit]) refuse = `SL_REP_OUT_NO_RESOURCE;
    else if (head_auto && window_short) refuse = `SL_REP_OUT_WINDOW;
  end

  // Room of the rank and window of the subchannel in progress
  reg [`SL_REP_STATE_W-1:0] state_reg;
  reg cur_auto_reg;
  reg cur_kind_reg;
  reg debit_refused_reg;

  wire cur_sc = cur_loc_reg[`SL_REP_LOC_SC];
  wire [`SL_REP_RANK_W-1:0] cur_sel = cur_loc_reg[`SL_REP_LOC_SC:`SL_REP_LOC_RANK];
  wire [`SL_REF_ROOM_W-1:0] room = s_ref_room[cur_sel*`SL_REF_ROOM_W+:`SL_REF_ROOM_W];
  wire [`SL_REF_LEFT_W-1:0] left = s_win_left[cur_sc*`SL_REF_LEFT_W+:`SL_REF_LEFT_W];
  // The fits are registered once more to keep the compares off the state machine.
  // A window fit of the cycle before asks for one cycle more.
  reg room_fits;
  reg window_fits;

  always @(posedge clk) begin
    if (!rst_n) begin
      room_fits   <= 1'b0;
      window_fits <= 1'b0;
    end else begin
      room_fits   <= ({{(LENW - `SL_REF_ROOM_W) {1'b0}}, room} >= ppr_len);
      window_fits <= ({{(LENW + 1 - `SL_REF_LEFT_W) {1'b0}}, left} > len_slack);
    end
  end
  wire [4:0] cur_res_bit = {cur_sc, cur_loc_reg[`SL_REP_LOC_RANK], cur_loc_reg[`SL_REP_LOC_BG]};

  // Copy engine
  reg cur_sc_next;
  reg [BW-1:0] redir_dst_bank_next;
  reg [RW-1:0] redir_dst_row_next;
  reg copy_start;
  reg copy_spare;
  reg copy_back;
  reg [BW-1:0] copy_bank;
  reg [RW-1:0] copy_row;
  reg [RW-1:0] copy_last_row;
  wire copy_done;

  sl_repair_copy u_copy (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (copy_start),
      .start_spare     (copy_spare),
      .start_back      (copy_back),
      .start_sc        (cur_sc_next),
      .start_bank      (copy_bank),
      .start_row       (copy_row),
      .start_last_row  (copy_last_row),
      .start_dst_bank  (redir_dst_bank_next),
      .start_dst_row   (redir_dst_row_next),
      .cfg_map_cfg     (map_cfg_reg),
      .cfg_pace        (cfg_rep_pace[`SL_REP_PACE_PACE]),
      .done            (copy_done),
      .m_copy_valid    (m_copy_valid),
      .m_copy_ready    (m_copy_ready),
      .m_copy_sc       (m_copy_sc),
      .m_copy_bank     (m_copy_bank),
      .m_copy_row      (m_copy_row),
      .m_copy_col      (m_copy_col),
      .m_copy_slot     (m_copy_slot),
      .s_copy_done     (s_copy_done),
      .s_copy_done_slot(s_copy_done_slot),
      .lock_valid      (m_lock_valid),
      .lock_sc         (m_lock_sc),
      .lock_bank       (m_lock_bank),
      .lock_row        (m_lock_row),
      .lock_col        (m_lock_col),
      .dst_bank        (m_copy_dst_bank),
      .dst_row         (m_copy_dst_row),
      .dst_col         (m_copy_dst_col),
      .next_row        (m_copy_next_row),
      .next_col        (m_copy_next_col)
  );

  // Next state
  reg [`SL_REP_STATE_W-1:0] state_next;
  reg pop;
  reg finish;
  reg [`SL_REP_OUT_W-1:0] outcome;
  reg spare_set;
  reg redir_set;
  reg [`SL_REP_PHASE_W-1:0] phase_next;
  reg hold_next;
  reg start_next;
  reg res_clear;

  assign clear_row  = finish && (outcome == `SL_REP_OUT_DONE) && (cur_kind_reg == `SL_REP_KIND_PPR);
  assign clear_bank = finish && (cur_kind_reg == `SL_REP_KIND_SPARE);

  always @* begin
    state_next          = state_reg;
    pop                 = 1'b0;
    finish              = 1'b0;
    outcome             = `SL_REP_OUT_DONE;
    spare_set           = 1'b0;
    redir_set           = 1'b0;
    phase_next          = m_redir_phase;
    hold_next           = m_ppr_hold;
    start_next          = 1'b0;
    res_clear           = 1'b0;
    copy_start          = 1'b0;
    copy_spare          = 1'b0;
    copy_back           = 1'b0;
    copy_bank           = m_redir_bank;
    copy_row            = m_redir_row;
    copy_last_row       = m_redir_row;
    cur_sc_next         = cur_sc;
    redir_dst_bank_next = m_redir_dst_bank;
    redir_dst_row_next  = m_redir_dst_row;

    case (state_reg)
      `SL_REP_STATE_IDLE: begin
        cur_sc_next         = head_sc;
        redir_dst_bank_next = {head_rank, staging_bank};
        redir_dst_row_next  = head_spare_row;
        if (fifo_count_reg != {FW{1'b0}}) begin
          pop = 1'b1;
          if (refuse != `SL_REP_OUT_DONE) begin
            // Refused at once, reported below
          end else if (head_kind == `SL_REP_KIND_SPARE) begin
            spare_set     = 1'b1;
            copy_start    = 1'b1;
            copy_spare    = 1'b1;
            copy_bank     = {head_rank, head_bank};
            copy_row      = {RW{1'b0}};
            copy_last_row = head_base - 1'b1;
            state_next    = `SL_REP_STATE_SPARE_COPY;
          end else begin
            redir_set     = 1'b1;
            phase_next    = `SL_REP_PHASE_IN;
            copy_start    = 1'b1;
            copy_bank     = {head_rank, head_bank};
            copy_row      = head_row;
            copy_last_row = head_row;
            state_next    = `SL_REP_STATE_COPY_IN;
          end
        end
      end

      `SL_REP_STATE_SPARE_COPY: begin
        if (copy_done) begin
          finish     = 1'b1;
          state_next = `SL_REP_STATE_IDLE;
        end
      end

      `SL_REP_STATE_COPY_IN: begin
        if (copy_done) begin
          phase_next = `SL_REP_PHASE_HELD;
          state_next = cur_auto_reg ? `SL_REP_STATE_WAIT_WINDOW : `SL_REP_STATE_QUIESCE;
        end
      end

      `SL_REP_STATE_WAIT_WINDOW: begin
        hold_next = 1'b0;
        if (window_fits && !m_ppr_hold) state_next = `SL_REP_STATE_QUIESCE;
      end

      `SL_REP_STATE_QUIESCE: begin
        hold_next = 1'b1;
        if (m_ppr_hold && s_ppr_quiet) begin
          if (!room_fits) begin
            hold_next  = 1'b0;
            phase_next = `SL_REP_PHASE_OUT;
            copy_start = 1'b1;
            copy_back  = 1'b1;
            state_next = `SL_REP_STATE_COPY_OUT;
          end else if (cur_auto_reg && !window_fits) begin
            hold_next  = 1'b0;
            state_next = `SL_REP_STATE_WAIT_WINDOW;
          end else begin
            start_next = 1'b1;
            res_clear  = 1'b1;
            state_next = `SL_REP_STATE_SEQUENCE;
          end
        end
      end

      `SL_REP_STATE_SEQUENCE: begin
        if (s_ppr_done) begin
          hold_next  = 1'b0;
          phase_next = `SL_REP_PHASE_OUT;
          copy_start = 1'b1;
          copy_back  = 1'b1;
          state_next = `SL_REP_STATE_COPY_OUT;
        end
      end

      `SL_REP_STATE_COPY_OUT: begin
        if (copy_done) begin
          finish     = 1'b1;
          outcome    = debit_refused_reg ? `SL_REP_OUT_DEBIT : `SL_REP_OUT_DONE;
          phase_next = `SL_REP_PHASE_NONE;
          state_next = `SL_REP_STATE_IDLE;
        end
      end

      default: state_next = `SL_REP_STATE_IDLE;
    endcase
  end

  wire refused_now = (state_reg == `SL_REP_STATE_IDLE) && pop && (refuse != `SL_REP_OUT_DONE);

  // FIFO
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
      auto_valid_reg <= 1'b0;
      auto_kind_reg  <= 1'b0;
      auto_loc_reg   <= {LW{1'b0}};
    end else begin
      auto_valid_reg <= auto_valid;
      auto_kind_reg  <= auto_kind;
      auto_loc_reg   <= auto_loc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_count_reg <= {FW{1'b0}};
      fifo_rd_reg    <= 2'd0;
      fifo_wr_reg    <= 2'd0;
      for (q = 0; q < DEPTH; q = q + 1) fifo_reg[q] <= {QW{1'b0}};
    end else begin
      if (sw_push && auto_valid_reg) begin
        fifo_reg[fifo_wr_reg]      <= {1'b0, req_data[`SL_REP_LOC_KIND], req_data[LW-1:0]};
        fifo_reg[fifo_wr_reg+2'd1] <= {1'b1, auto_kind_reg, auto_loc_reg};
        fifo_wr_reg                <= fifo_wr_reg + 2'd2;
      end else if (sw_push) begin
        fifo_reg[fifo_wr_reg] <= {1'b0, req_data[`SL_REP_LOC_KIND], req_data[LW-1:0]};
        fifo_wr_reg           <= fifo_wr_reg + 2'd1;
      end else if (auto_valid_reg) begin
        fifo_reg[fifo_wr_reg] <= {1'b1, auto_kind_reg, auto_loc_reg};
        fifo_wr_reg           <= fifo_wr_reg + 2'd1;
      end
      if (pop) fifo_rd_reg <= fifo_rd_reg + 2'd1;
      fifo_count_reg <= fifo_count_reg + {{(FW - 1) {1'b0}}, sw_push} +
          {{(FW - 1) {1'b0}}, auto_valid_reg} - {{(FW - 1) {1'b0}}, pop};
    end
  end

  // Request in progress, redirect and PPR control
  reg sw_drop_reg;
  reg auto_drop_reg;
  reg [SW-1:0] spare_bank_reg[0:`SL_REP_RANKS-1];
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= `SL_REP_STATE_IDLE;
      cur_loc_reg       <= {LW{1'b0}};
      cur_auto_reg      <= 1'b0;
      cur_kind_reg      <= `SL_REP_KIND_PPR;
      debit_refused_reg <= 1'b0;
      m_spare_valid     <= {`SL_REP_RANKS{1'b0}};
      m_spare_busy      <= 1'b0;
      m_spare_sel       <= {`SL_REP_RANK_W{1'b0}};
      for (k = 0; k < `SL_REP_RANKS; k = k + 1) spare_bank_reg[k] <= {SW{1'b0}};
      m_redir_valid    <= 1'b0;
      m_redir_sc       <= 1'b0;
      m_redir_bank     <= {BW{1'b0}};
      m_redir_row      <= {RW{1'b0}};
      m_redir_phase    <= `SL_REP_PHASE_NONE;
      m_redir_dst_bank <= {BW{1'b0}};
      m_redir_dst_row  <= {RW{1'b0}};
      m_ppr_hold       <= 1'b0;
      m_ppr_start      <= 1'b0;
      m_ppr_sc         <= 1'b0;
      m_ppr_rank       <= 1'b0;
      m_ppr_bg         <= {`SL_BG_W{1'b0}};
      m_ppr_ba         <= {`SL_BA_W{1'b0}};
      m_ppr_row        <= {RW{1'b0}};
      ppr_res          <= {`SL_APB_DATA_W{1'b0}};
      rep_result       <= {`SL_APB_DATA_W{1'b0}};
      rep_drops        <= {`SL_APB_DATA_W{1'b0}};
      ev_done          <= 1'b0;
      ev_refused       <= 1'b0;
      ev_drop          <= 1'b0;
      sw_drop_reg      <= 1'b0;
      auto_drop_reg    <= 1'b0;
    end else begin
      state_reg     <= state_next;
      m_redir_phase <= phase_next;
      m_ppr_hold    <= hold_next;
      m_ppr_start   <= start_next;

      if ((state_reg == `SL_REP_STATE_IDLE) && pop) begin
        cur_loc_reg       <= head_loc;
        cur_auto_reg      <= head_auto;
        cur_kind_reg      <= head_kind;
        debit_refused_reg <= 1'b0;
        m_ppr_sc          <= head_sc;
        m_ppr_rank        <= head_rank;
        m_ppr_bg          <= head_bg;
        m_ppr_ba          <= head_ba;
        m_ppr_row         <= head_row;
      end

      if (spare_set) begin
        m_spare_valid[head_sel]  <= 1'b1;
        spare_bank_reg[head_sel] <= head_bank;
        m_spare_busy             <= 1'b1;
        m_spare_sel              <= head_sel;
      end
      if (finish && (cur_kind_reg == `SL_REP_KIND_SPARE)) m_spare_busy <= 1'b0;

      // Direct restore of a spared bank while disabled
      if (spare_wr && !ctrl_enable) begin
        for (k = 0; k < `SL_REP_RANKS; k = k + 1) begin
          if (wr_strb[k]) begin
            m_spare_valid[k]  <= wr_data[8*k+`SL_REP_SPARE_VALID];
            spare_bank_reg[k] <= wr_data[8*k+:SW];
          end
        end
      end

      if (redir_set) begin
        m_redir_valid    <= 1'b1;
        m_redir_sc       <= head_sc;
        m_redir_bank     <= {head_rank, head_bank};
        m_redir_row      <= head_row;
        m_redir_dst_bank <= redir_dst_bank_next;
        m_redir_dst_row  <= redir_dst_row_next;
      end
      if (finish && (cur_kind_reg == `SL_REP_KIND_PPR)) m_redir_valid <= 1'b0;

      if ((state_reg == `SL_REP_STATE_QUIESCE) && m_ppr_hold && s_ppr_quiet && !room_fits)
        debit_refused_reg <= 1'b1;

      // Resources: a write, then the clear of a sequence start
      if (ppr_res_wr) begin
        for (k = 0; k < 4; k = k + 1) begin
          if (wr_strb[k]) ppr_res[8*k+:8] <= wr_data[8*k+:8];
        end
      end
      if (res_clear) ppr_res[cur_res_bit] <= 1'b0;

      // Results
      if (refused_now) begin
        rep_result <= {1'b1, refuse, head_auto, head_kind, head_loc};
      end else if (finish) begin
        rep_result <= {1'b1, outcome, cur_auto_reg, cur_kind_reg, cur_loc_reg};
      end
      ev_done <= finish && (outcome == `SL_REP_OUT_DONE);
      ev_refused <= refused_now || (finish && (outcome != `SL_REP_OUT_DONE));
      // Drops are counted a cycle after their pulse, to keep the policy off the adder
      ev_drop <= sw_drop || auto_drop;
      sw_drop_reg <= sw_drop;
      auto_drop_reg <= auto_drop;
      rep_drops <= rep_drops + {{(`SL_APB_DATA_W - 1) {1'b0}}, sw_drop_reg} +
          {{(`SL_APB_DATA_W - 1) {1'b0}}, auto_drop_reg};
    end
  end

  genvar g;
  generate
    for (g = 0; g < `SL_REP_RANKS; g = g + 1) begin : g_spare
      assign m_spare_bank[g*SW+:SW] = spare_bank_reg[g];
      assign rep_spare[8*g+:8] = {m_spare_valid[g], {(7 - SW) {1'b0}}, spare_bank_reg[g]};
    end
  endgenerate

  // Status words
  wire busy = (state_reg != `SL_REP_STATE_IDLE);

  assign rep_status = {21'd0, fifo_count_reg, 1'b0, state_reg, 3'd0, busy};
  assign rep_current = {
    busy, 4'd0, cur_auto_reg & busy, cur_kind_reg & busy, cur_loc_reg & {LW{busy}}
  };

endmodule
