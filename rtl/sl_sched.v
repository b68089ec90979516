// Scheduler of one subchannel
//
// Requests from the arbiter enter a 64-entry read queue or a 32-entry write
// queue, where the same-line rules are settled by one line compare per insert.
// A two-stage pick issues at most one row and one column command per cycle,
// FR-FCFS with class priority, age caps and write drains, and maintenance
// requests take the row slot when they need it. Decoded lines come back by tag
// and leave through a return stage with a one-line skid. A copy read of the
// repair engine is an ordinary read whose line, once decoded or forwarded,
// goes back into the write queue as the copy write of its destination, and a
// held rank is drained, closed and then given the repair sequence's commands.

`include "sl_defs.vh"

module sl_sched (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,

    // Queue insert from the arbiter
    input wire                      s_ins_valid,
    input wire                      s_ins_write,
    input wire [    `SL_PORT_W-1:0] s_ins_port,
    input wire                      s_ins_stream,
    input wire [    `SL_BANK_W-1:0] s_ins_bank,
    input wire [     `SL_ROW_W-1:0] s_ins_row,
    input wire [     `SL_COL_W-1:0] s_ins_col,
    input wire [`SL_RTN_SLOT_W-1:0] s_ins_slot,
    input wire [    `SL_MASK_W-1:0] s_ins_mask,
    input wire [    `SL_LINE_W-1:0] s_ins_data,

    // Copy destinations per window entry, and copy writes placed
    input  wire [`SL_REP_WIN*`SL_BANK_W-1:0] s_copy_dst_bank,
    input  wire [ `SL_REP_WIN*`SL_ROW_W-1:0] s_copy_dst_row,
    input  wire [ `SL_REP_WIN*`SL_COL_W-1:0] s_copy_dst_col,
    output wire                              m_copy_done,
    output wire [         `SL_REP_WIN_W-1:0] m_copy_done_slot,

    // Queue entry releases towards the arbiter
    output wire [             1:0] m_rq_free_valid,
    output wire [2*`SL_PORT_W-1:0] m_rq_free_port,
    output wire                    m_wq_free_valid,
    output wire [  `SL_PORT_W-1:0] m_wq_free_port,
    output wire                    m_wq_alloc_valid,
    output wire [  `SL_PORT_W-1:0] m_wq_alloc_port,

    // Legality for the next cycle
    input wire [`SL_NUM_BANKS-1:0] bank_act_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_rd_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_wr_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_pre_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_rd_near,
    input wire [   `SL_NUM_SB-1:0] group_ref_ok,
    input wire [`SL_NUM_RANKS-1:0] rank_ref_ok,

    // Issued row command
    output wire                         m_row_valid,
    output wire [    `SL_DFI_CMD_W-1:0] m_row_cmd,
    output wire [       `SL_RANK_W-1:0] m_row_rank,
    output wire [         `SL_BG_W-1:0] m_row_bg,
    output wire [         `SL_BA_W-1:0] m_row_ba,
    output wire [        `SL_ROW_W-1:0] m_row_row,
    output wire                         m_row_ab,
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_row_payload,

    // Issued column command
    output wire                     m_col_valid,
    output wire [`SL_DFI_CMD_W-1:0] m_col_cmd,
    output wire [   `SL_RANK_W-1:0] m_col_rank,
    output wire [     `SL_BG_W-1:0] m_col_bg,
    output wire [     `SL_BA_W-1:0] m_col_ba,
    output wire [    `SL_COL_W-1:0] m_col_col,
    output wire [    `SL_TAG_W-1:0] m_col_tag,
    output wire [   `SL_FOLD_W-1:0] m_col_fold,

    // Write data half-lines towards the encoder
    output wire                  m_wdata_valid,
    output wire                  m_wdata_half,
    output wire [`SL_HALF_W-1:0] m_wdata,
    output wire [`SL_FOLD_W-1:0] m_wdata_fold,
    output wire                  m_wdata_poison,

    // Decoded read lines
    input wire                      s_dec_valid,
    input wire [     `SL_TAG_W-1:0] s_dec_tag,
    input wire [    `SL_LINE_W-1:0] s_dec_data,
    input wire [ `SL_ECC_RES_W-1:0] s_dec_result,
    input wire [`SL_ERR_SYND_W-1:0] s_dec_synd,
    input wire [    `SL_FOLD_W-1:0] s_dec_fold,

    // Read return towards the crossbar
    output wire                      m_rtn_valid,
    input  wire                      m_rtn_ready,
    output wire [    `SL_PORT_W-1:0] m_rtn_port,
    output wire [`SL_RTN_SLOT_W-1:0] m_rtn_slot,
    output wire [    `SL_LINE_W-1:0] m_rtn_data,
    output wire [`SL_AXI_RESP_W-1:0] m_rtn_resp,

    // Decode events towards reliability
    output wire                      m_err_valid,
    output wire [ `SL_ECC_RES_W-1:0] m_err_type,
    output wire [    `SL_PORT_W-1:0] m_err_port,
    output wire                      m_err_retry,
    output wire                      m_err_final,
    output wire [    `SL_FOLD_W-1:0] m_err_fold,
    output wire [`SL_ERR_SYND_W-1:0] m_err_synd,
    output wire                      m_scrub_done,
    output wire                      m_swb_drop,

    // Refresh and self-refresh requests
    input  wire                     s_ref_valid,
    input  wire [`SL_DFI_CMD_W-1:0] s_ref_cmd,
    input  wire                     s_ref_ab,
    input  wire [   `SL_RANK_W-1:0] s_ref_rank,
    input  wire [     `SL_BA_W-1:0] s_ref_ba,
    input  wire                     s_ref_force,
    output wire                     s_ref_done,

    // Refresh management and victim refresh
    input  wire                               s_rfm_valid,
    input  wire [             `SL_RANK_W-1:0] s_rfm_rank,
    input  wire [               `SL_BA_W-1:0] s_rfm_ba,
    input  wire                               s_rfm_force,
    output wire                               s_rfm_done,
    input  wire                               s_vr_valid,
    input  wire [             `SL_BANK_W-1:0] s_vr_bank,
    input  wire [          `SL_NUM_BANKS-1:0] s_vr_hot,
    input  wire [              `SL_ROW_W-1:0] s_vr_row,
    output wire                               s_vr_done,
    input  wire [          `SL_NUM_BANKS-1:0] rh_act_hold,
    input  wire [          `SL_NUM_BANKS-1:0] rh_agg_valid,
    input  wire [`SL_NUM_BANKS*`SL_ROW_W-1:0] rh_agg_row,
    output wire [          `SL_NUM_BANKS-1:0] m_vr_prefer,

    // Repair sequence on a held rank
    input  wire                         s_ppr_hold,
    input  wire [       `SL_RANK_W-1:0] s_ppr_rank,
    output wire                         m_ppr_quiet,
    input  wire                         s_ppr_cmd_valid,
    input  wire [    `SL_DFI_CMD_W-1:0] s_ppr_cmd,
    input  wire [         `SL_BG_W-1:0] s_ppr_bg,
    input  wire [         `SL_BA_W-1:0] s_ppr_ba,
    input  wire [        `SL_ROW_W-1:0] s_ppr_row,
    input  wire [`SL_DFI_PAYLOAD_W-1:0] s_ppr_payload,
    output wire                         m_ppr_cmd_done,
    output wire [    `SL_NUM_RANKS-1:0] m_ref_hold,

    // Configuration and status
    input  wire [`SL_APB_DATA_W-1:0] cfg_sched0,
    input  wire [`SL_APB_DATA_W-1:0] cfg_sched1,
    input  wire [`SL_APB_DATA_W-1:0] cfg_sched2,
    input  wire [`SL_APB_DATA_W-1:0] cfg_tim4,
    input  wire [`SL_APB_DATA_W-1:0] cfg_ras,
    output wire                      idle
);

  localparam RN = `SL_RQ_DEPTH;
  localparam WN = `SL_WQ_DEPTH;

  // Configuration
  wire [  `SL_WQ_CNT_W-1:0] wr_high = cfg_sched0[`SL_SCHED_WR_HIGH];
  wire [  `SL_WQ_CNT_W-1:0] wr_low = cfg_sched0[`SL_SCHED_WR_LOW];
  wire [  `SL_WQ_CNT_W-1:0] wr_min = cfg_sched0[`SL_SCHED_WR_MIN_BURST];
  wire [     `SL_AGE_W-1:0] stream_cap = cfg_sched1[`SL_SCHED_STREAM_CAP];
  wire [     `SL_AGE_W-1:0] be_cap = cfg_sched1[`SL_SCHED_BE_CAP];
  wire [     `SL_AGE_W-1:0] wr_cap = cfg_sched2[`SL_SCHED_WR_CAP];
  wire [       `SL_T_W-1:0] cfg_wl = cfg_tim4[`SL_TIM4_WL];
  wire                      retry_en = cfg_ras[`SL_RAS_CFG_RETRY_EN];
  wire                      wb_en = cfg_ras[`SL_RAS_CFG_SCRUB_WB_EN];

  // Internal nets
  wire [    `SL_FOLD_W-1:0] ins_line = {s_ins_bank, s_ins_row, s_ins_col};
  wire                      ins_read = s_ins_valid & ~s_ins_write;
  wire                      ins_wr = s_ins_valid & s_ins_write;

  wire [  `SL_RQ_IDX_W-1:0] rq_free_idx;
  wire                      rq_full;
  wire                      rq_empty;
  wire [            RN-1:0] rq_valid_vec;
  wire [            RN-1:0] rq_cam_hold;
  wire [    `SL_PORT_W-1:0] rq_dec_port;
  wire [`SL_RTN_SLOT_W-1:0] rq_dec_slot;
  wire                      rq_dec_scrub;
  wire                      rq_dec_retried;
  wire                      rq_dec_final;
  wire                      rq_dec_expected;
  wire [            RN-1:0] rq_done_vec;
  wire                      rq_fwd_ready;
  wire [  `SL_RQ_IDX_W-1:0] rq_fwd_idx;
  wire [  `SL_WQ_IDX_W-1:0] rq_fwd_src;
  wire                      rq_fwd_scrub;
  wire [    `SL_PORT_W-1:0] rq_fwd_done_port;
  wire [`SL_RTN_SLOT_W-1:0] rq_fwd_done_slot;
  wire                      rq_fwd_done_scrub;
  wire [            RN-1:0] rq_col_cand;
  wire [            RN-1:0] rq_drain_keep;
  wire [            RN-1:0] rq_row_cand;
  wire [         RN*RN-1:0] rq_beaten_by;
  wire [            RN-1:0] rq_retried_vec;
  wire                      rq_retry_paused;
  wire                      rq_retry_rh;
  wire [ RN*`SL_BANK_W-1:0] rq_bank_flat;
  wire [  RN*`SL_ROW_W-1:0] rq_row_flat;
  wire [  RN*`SL_COL_W-1:0] rq_col_flat;
  wire [            RN-1:0] rq_open_vec;
  wire [ `SL_NUM_BANKS-1:0] rq_hit_bank;
  wire [ `SL_NUM_BANKS-1:0] rq_stream_bank;
  wire                      rq_read_pending;
  wire                      rq_aged_pending;
  wire                      rq_urgent_pending;
  wire                      rq_be_aged_pending;
  wire [ `SL_NUM_BANKS-1:0] rq_urgent_bank;
  wire [ `SL_NUM_BANKS-1:0] rq_urgent_held;
  wire [ `SL_NUM_BANKS-1:0] rq_vr_clear;
  wire [            RN-1:0] rq_exempt_vec;
  wire                      rq_after_drain;
  wire                      rq_be_after_drain;
  wire [  `SL_RQ_CNT_W-1:0] rq_count;
  wire [            RN-1:0] rq_ins_hot;
  wire [            RN-1:0] rq_ins_same;
  wire [            RN-1:0] rq_pre_holder;
  wire [            RN-1:0] rq_row_need;
  wire [            RN-1:0] xq_rq_wr_keep;
  wire [            RN-1:0] xq_rq_wr_aged;

  wire                      wq_ins_fwd;
  wire [  `SL_WQ_IDX_W-1:0] wq_ins_src;
  wire                      wq_ins_coalesce;
  wire                      wq_ins_alloc;
  wire [  `SL_WQ_IDX_W-1:0] wq_ins_widx;
  wire                      wq_wb_conflict;
  wire [  `SL_WQ_IDX_W-1:0] wq_free_idx;
  wire [  `SL_WQ_CNT_W-1:0] wq_count;
  wire                      wq_empty;
  wire [    `SL_PORT_W-1:0] wq_rmw_port;
  wire                      wq_rmw_expected;
  wire [    `SL_MASK_W-1:0] wq_look_mask;
  wire                      wq_look_poison;
  wire [    `SL_FOLD_W-1:0] wq_look_fold;
  wire                      wq_free_valid;
  wire [    `SL_PORT_W-1:0] wq_free_port;
  wire [            WN-1:0] wq_col_wr;
  wire [            WN-1:0] wq_col_rmw;
  wire [            WN-1:0] wq_row;
  wire [         WN*WN-1:0] wq_older;
  wire [ WN*`SL_BANK_W-1:0] wq_bank_flat;
  wire [  WN*`SL_ROW_W-1:0] wq_row_flat;
  wire [  WN*`SL_COL_W-1:0] wq_col_flat;
  wire [            WN-1:0] wq_open_vec;
  wire [            WN-1:0] wq_merged_vec;
  wire [            WN-1:0] wq_unmerged_vec;
  wire                      cp_ins;
  wire                      ins_copy;
  wire                      wb_skip;
  reg  [   `SL_REP_WIN_W:0] resv_reg;
  wire [  `SL_WQ_IDX_W-1:0] wq_cp_idx;
  wire                      wq_cp_room;
  wire [            WN-1:0] wq_aged_vec;
  wire [ `SL_NUM_BANKS-1:0] wq_hit_bank;
  wire [            WN-1:0] wq_host_write;
  wire [            WN-1:0] wq_cp_take;
  wire [            WN-1:0] wq_drain_hit;
  wire [            WN-1:0] wq_aged_pending;
  wire [            WN-1:0] xq_wq_rd_keep;
  wire [            WN-1:0] xq_wq_rd_wait;
  wire [  `SL_WQ_CNT_W-1:0] wq_issuable;
  wire                      wq_work;
  wire                      wq_aged_write;

  wire                      wr_room;
  wire                      wr_read;
  wire [  `SL_WQ_IDX_W-1:0] wr_read_idx;
  wire [    `SL_MASK_W-1:0] wq_read_mask;
  wire                      wq_read_poison;
  wire                      fwd_free;
  wire                      fwd_valid;
  wire [    `SL_LINE_W-1:0] fwd_data;
  wire [    `SL_MASK_W-1:0] fwd_mask;
  wire                      fwd_poison;
  wire                      wbuf_empty;

  wire                      fwd_launch_ok;
  wire                      rtn_overflow;
  wire                      rtn_skid_valid;
  wire                      rtn_empty;

  wire [ `SL_NUM_BANKS-1:0] maint_block;
  wire [ `SL_NUM_RANKS-1:0] maint_block_rise;
  wire [ `SL_NUM_BANKS-1:0] queue_block;
  wire [ `SL_NUM_RANKS-1:0] queue_block_rise;
  wire                      maint_valid;
  wire [ `SL_DFI_CMD_W-1:0] maint_cmd;
  wire [    `SL_BANK_W-1:0] maint_bank;
  wire [     `SL_ROW_W-1:0] maint_row;
  wire                      maint_ab;
  wire                      maint_rank_wide;
  wire                      maint_urgent_area;
  wire                      maint_taken;
  wire                      maint_busy;

  wire                      row_valid;
  wire [ `SL_DFI_CMD_W-1:0] row_cmd;
  wire [    `SL_BANK_W-1:0] row_bank;
  wire [     `SL_ROW_W-1:0] row_row;
  wire                      row_ab;
  wire                      agg_rq;
  wire                      agg_wq;
  wire [  `SL_RQ_IDX_W-1:0] agg_idx;
  wire                      col_valid;
  wire [ `SL_DFI_CMD_W-1:0] col_cmd;
  wire [    `SL_BANK_W-1:0] col_bank;
  wire [     `SL_ROW_W-1:0] col_row;
  wire [     `SL_COL_W-1:0] col_col;
  wire [     `SL_TAG_W-1:0] col_tag;
  wire                      rd_issue;
  wire                      wr_issue;
  wire                      rmw_issue;
  wire                      retry_issue;
  wire [  `SL_RQ_IDX_W-1:0] issue_idx;
  wire                      row_live;
  wire [    `SL_BANK_W-1:0] row_live_bank;
  wire                      row_live_act;

  // The candidates see the row-hammer hold a cycle late; stage 2 of the pick
  // checks the current hold, so a held ACT is still never issued
  reg  [ `SL_NUM_BANKS-1:0] act_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) act_hold_reg <= {`SL_NUM_BANKS{1'b0}};
    else act_hold_reg <= rh_act_hold;
  end

  // Free-running age clock
  reg [`SL_AGE_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) now_reg <= {`SL_AGE_W{1'b0}};
    else now_reg <= now_reg + 1'b1;
  end

  // Issued row command, registered. The queues and the open-row table apply it
  // in the next cycle together with their own state, so the late issue decision
  // reaches only these flops.
  reg last_act_reg;
  reg last_pre_reg;
  reg last_maint_reg;
  reg last_wide_reg;
  reg [`SL_BANK_W-1:0] last_bank_reg;
  reg [`SL_ROW_W-1:0] last_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_act_reg   <= 1'b0;
      last_pre_reg   <= 1'b0;
      last_maint_reg <= 1'b0;
    end else begin
      last_act_reg   <= row_valid & (row_cmd == `SL_CMD_ACT);
      last_pre_reg   <= row_valid & (row_cmd == `SL_CMD_PRE);
      last_maint_reg <= row_valid & (row_cmd != `SL_CMD_ACT) & (row_cmd != `SL_CMD_PRE);
    end
  end

  always @(posedge clk) begin
    last_wide_reg <= row_ab | (row_cmd == `SL_CMD_SRE) | (row_cmd == `SL_CMD_SRX);
    last_bank_reg <= row_bank;
    last_row_reg  <= row_row;
  end

  // Open-row table, behind the issued row commands by one cycle
  reg [`SL_NUM_BANKS-1:0] open_valid_reg;
  reg [`SL_NUM_BANKS*`SL_ROW_W-1:0] open_row_reg;
  reg [`SL_NUM_BANKS-1:0] open_now;

  always @* begin
    open_now = open_valid_reg;
    if (last_act_reg) open_now[last_bank_reg] = 1'b1;
    if (last_pre_reg) open_now[last_bank_reg] = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) open_valid_reg <= {`SL_NUM_BANKS{1'b0}};
    else open_valid_reg <= open_now;
  end

  always @(posedge clk) begin
    if (last_act_reg) open_row_reg[last_bank_reg*`SL_ROW_W+:`SL_ROW_W] <= last_row_reg;
  end

  // Banks in their refresh time. A REF, RFM, SRE or SRX marks its banks until
  // the bank timers first allow an ACT again, which is after tRFCsb, tRFC1,
  // tRFMsb or tXS.
  reg [`SL_NUM_BANKS-1:0] refresh_wait_reg;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < `SL_NUM_BANKS; bank_index = bank_index + 1) begin : g_refresh
      localparam [`SL_BANK_W-1:0] BANK = bank_index;
      wire covered = last_maint_reg & (BANK[`SL_BANK_RANK] == last_bank_reg[`SL_BANK_RANK]) &
                     (last_wide_reg | (BANK[`SL_BANK_BA] == last_bank_reg[`SL_BANK_BA]));

      always @(posedge clk) begin
        if (!rst_n) refresh_wait_reg[bank_index] <= 1'b0;
        else if (covered) refresh_wait_reg[bank_index] <= 1'b1;
        else if (bank_act_ok[bank_index]) refresh_wait_reg[bank_index] <= 1'b0;
      end
    end
  endgenerate

  // Bank state of a new entry, including the previous cycle's row command
  function [1:0] bank_look;
    input [`SL_BANK_W-1:0] bank;
    input [`SL_ROW_W-1:0] row;
    input act;
    input pre;
    input [`SL_BANK_W-1:0] cmd_bank;
    input [`SL_ROW_W-1:0] cmd_row;
    input [`SL_NUM_BANKS-1:0] open_valid;
    input [`SL_NUM_BANKS*`SL_ROW_W-1:0] open_row;
    begin
      if (act && (cmd_bank == bank)) bank_look = {1'b1, cmd_row == row};
      else if (pre && (cmd_bank == bank)) bank_look = 2'b00;
      else
        bank_look = {
          open_valid[bank], open_valid[bank] & (open_row[bank*`SL_ROW_W+:`SL_ROW_W] == row)
        };
    end
  endfunction

  wire [1:0] ins_state = bank_look(
      s_ins_bank,
      s_ins_row,
      last_act_reg,
      last_pre_reg,
      last_bank_reg,
      last_row_reg,
      open_valid_reg,
      open_row_reg
  );

  // Write drain
  reg drain_reg;
  reg [`SL_WQ_CNT_W-1:0] burst_reg;

  // A write past WR_CAP that has seen no WR for another WR_CAP cycles is
  // starved. Urgent streaming reads would otherwise be able to cut every
  // drain before its first WR for as long as they keep coming.
  reg [`SL_AGE_W-1:0] starve_count_reg;
  reg starve_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      starve_count_reg <= {`SL_AGE_W{1'b0}};
      starve_reg       <= 1'b0;
    end else if (wr_issue || !wq_aged_write) begin
      starve_count_reg <= {`SL_AGE_W{1'b0}};
      starve_reg       <= 1'b0;
    end else if (!starve_reg) begin
      starve_count_reg <= starve_count_reg + 1'b1;
      starve_reg       <= starve_count_reg >= wr_cap;
    end
  end

  // An aged read keeps a drain from starting unless a write is past its own
  // cap. Such a write waits too while the streaming reads or best-effort reads
  // past BE_CAP left over from the previous drain have not issued, or under a
  // steady write load drains would follow each other with a read or two
  // between them. A best-effort read behind an older write past WR_CAP on
  // its bank does not hold the drain, and a starved write waits for no
  // best-effort read. An urgent streaming read ends a drain at once and keeps
  // any from starting, unless a write is starved, whose drain then issues one
  // WR first. Work counts only the writes that can go on, so a drain whose
  // writes wait on maintenance ends instead of holding the reads.
  wire urgent_stop = rq_urgent_pending & ~(starve_reg & (burst_reg == {`SL_WQ_CNT_W{1'b0}}));
  wire drain_start = wq_work &
                     ((~rq_urgent_pending & ((wq_issuable >= wr_high) | ~rq_read_pending) &
                       ~rq_aged_pending) |
                      (wq_aged_write & ~rq_after_drain & (~rq_be_after_drain | starve_reg) &
                       (~rq_urgent_pending | starve_reg)));
  wire drain_stop  = ~wq_work | urgent_stop |
                     ((wq_issuable <= wr_low) & rq_read_pending & ~wq_aged_write) |
                     (rq_be_aged_pending & (burst_reg >= wr_min));

  // The pick chooses its categories a cycle ahead, by the drain state it will meet
  wire drain_next = drain_reg ? ~drain_stop : drain_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= 1'b0;
      burst_reg <= {`SL_WQ_CNT_W{1'b0}};
    end else if (!drain_reg) begin
      drain_reg <= drain_start;
      burst_reg <= {`SL_WQ_CNT_W{1'b0}};
    end else begin
      drain_reg <= ~drain_stop;
      if (wr_issue && (burst_reg != {`SL_WQ_CNT_W{1'b1}})) burst_reg <= burst_reg + 1'b1;
    end
  end

  // Decode side
  // A poisoned line is lost for good, so it answers SLVERR without a retry
  wire dec_rq = s_dec_valid & ~s_dec_tag[`SL_TAG_RMW];
  wire dec_rmw = s_dec_valid & s_dec_tag[`SL_TAG_RMW];
  wire dec_bad = (s_dec_result == `SL_ECC_UE) | (s_dec_result == `SL_ECC_MISADDR);
  wire dec_lost = dec_bad | (s_dec_result == `SL_ECC_POISON);
  wire dec_copy = dec_rq & (rq_dec_port == `SL_REQ_COPY);
  wire dec_host_done = dec_rq & rq_dec_final & ~rq_dec_scrub & ~dec_copy;
  wire dec_scrub = dec_rq & rq_dec_scrub;

  // Retries waiting for their RD. The count and its nonzero flag are kept in
  // flops, so the hold stays off the candidate path. The pick field of a read
  // entry carries its retried flag, which tells an issued retry.
  reg [`SL_RQ_CNT_W-1:0] retry_count_reg;
  reg retry_wait_reg;

  wire retry_new = dec_rq & ~rq_dec_final;
  wire [`SL_RQ_CNT_W-1:0] retry_count_next = retry_count_reg +
      {{(`SL_RQ_CNT_W - 1) {1'b0}}, retry_new} - {{(`SL_RQ_CNT_W - 1) {1'b0}}, retry_issue};
  wire retry_wait = retry_wait_reg;
  wire retry_wait_next = retry_count_next != {`SL_RQ_CNT_W{1'b0}};

  // A waiting retry holds the other requests unless every waiting retry sits
  // in a bank that maintenance blocks or that is still in its refresh time.
  // The other reads and the writes then go on.
  wire retry_hold = retry_wait & ~rq_retry_paused;

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_count_reg <= {`SL_RQ_CNT_W{1'b0}};
      retry_wait_reg  <= 1'b0;
    end else begin
      retry_count_reg <= retry_count_next;
      retry_wait_reg  <= retry_wait_next;
    end
  end

  // One ACT to a held aggressor row passes per pending victim refresh of the
  // bank, taken by an urgent streaming read. Further urgent ACTs to the row
  // pass while row-hammer control serves another bank's victim refresh,
  // because the bank's own pair may be many pairs away. They stop at
  // 2^SL_RH_PASS_W - 1 ACTs in all, which bounds the row's count. The
  // registered issued row command counts them, and the count clears with the
  // aggressor.
  localparam PW = `SL_RH_PASS_W;

  reg [`SL_NUM_BANKS-1:0] agg_passed_reg;
  reg [`SL_NUM_BANKS-1:0] agg_full_reg;
  reg [`SL_NUM_BANKS*PW-1:0] agg_count_reg;
  reg [`SL_NUM_BANKS-1:0] vr_prefer_reg;
  wire [`SL_ROW_W-1:0] last_agg_row = rh_agg_row[last_bank_reg*`SL_ROW_W+:`SL_ROW_W];
  wire agg_pass = last_act_reg & rh_agg_valid[last_bank_reg] & (last_agg_row == last_row_reg);
  wire [`SL_NUM_BANKS-1:0] agg_pass_hot = {{(`SL_NUM_BANKS - 1) {1'b0}}, agg_pass} << last_bank_reg;
  integer p;

  always @(posedge clk) begin
    if (!rst_n) begin
      agg_passed_reg <= {`SL_NUM_BANKS{1'b0}};
      agg_full_reg   <= {`SL_NUM_BANKS{1'b0}};
      agg_count_reg  <= {`SL_NUM_BANKS * PW{1'b0}};
      vr_prefer_reg  <= {`SL_NUM_BANKS{1'b0}};
    end else begin
      agg_passed_reg <= (agg_passed_reg & rh_agg_valid) | agg_pass_hot;
      for (p = 0; p < `SL_NUM_BANKS; p = p + 1) begin
        if (!rh_agg_valid[p]) begin
          agg_count_reg[p*PW+:PW] <= {PW{1'b0}};
          agg_full_reg[p]         <= 1'b0;
        end else if (agg_pass_hot[p] & ~agg_full_reg[p]) begin
          agg_count_reg[p*PW+:PW] <= agg_count_reg[p*PW+:PW] + 1'b1;
          agg_full_reg[p]         <= &agg_count_reg[p*PW+1+:PW-1];
        end
      end
      vr_prefer_reg <= rq_urgent_held;
    end
  end

  // A victim refresh of a bank on which an urgent streaming read waits does
  // not start before that read's RD, because it would stand in front of it
  // with a second pair behind. Once the bank's pass is used, an urgent read
  // to the aggressor row is held again while no other bank's victim refresh
  // is handed over, and asks for its bank's victim refresh first. From then
  // on the refresh waits only for the urgent reads that the queue marked when
  // the read was held, or when the refresh was handed over while a read was
  // held. Reads that turn urgent later may find the pair in front of them,
  // which bounds the held read's wait.
  // A waiting retry may need the victim refresh, so it lifts the wait.
  //
  // No victim refresh starts on a bank whose ACTs are held at RAA_MMT. Its
  // victim ACTs pass the hold, so two rows would take the count two past the
  // MMT before the forced RFMsb, which may wait behind another group's.
  //
  // The bank is selected by its one-hot copy, which row-hammer control
  // registers beside the index to keep these selects off the index's fan-out.
  wire vr_offer = s_vr_valid & ~|(act_hold_reg & s_vr_hot) &
                  (~|(rq_urgent_bank & s_vr_hot) | |(rq_vr_clear & s_vr_hot) | retry_wait);
  assign m_vr_prefer = vr_prefer_reg;

  // Scrub write-back, held until the insert port and the old-data RAM are free
  reg wb_valid_reg;
  reg [`SL_FOLD_W-1:0] wb_line_reg;
  reg [`SL_LINE_W-1:0] wb_data_reg;

  // A copy read of the line drops its write-back like a host write does,
  // whether the write-back waits already or its scrub read is still queued.
  wire wb_want = dec_scrub & (s_dec_result == `SL_ECC_CE) & wb_en;
  wire wb_new = wb_want & ~wb_skip;
  wire wb_kill = wb_valid_reg & (wq_wb_conflict | ((ins_wr | ins_copy) & (ins_line == wb_line_reg)));
  // The arbiter sees the allocation a cycle late through m_wq_alloc_valid, so
  // two of its grants can still land after it. Three free entries cover both.
  // Entries reserved for copy writes are not free either.
  wire [`SL_WQ_CNT_W:0] wq_taken = {1'b0, wq_count} + {{(`SL_WQ_CNT_W - `SL_REP_WIN_W) {1'b0}}, resv_reg};
  wire wb_full = wb_valid_reg & ~wb_kill & ((WN - wq_taken) < 3);
  wire wb_alloc = wb_valid_reg & ~wb_kill & ~wb_full & ~ins_wr & ~dec_rmw & ~cp_ins;
  wire [1:0] wb_state = bank_look(
      wb_line_reg[`SL_FOLD_W-1-:`SL_BANK_W],
      wb_line_reg[`SL_FOLD_ROW],
      last_act_reg,
      last_pre_reg,
      last_bank_reg,
      last_row_reg,
      open_valid_reg,
      open_row_reg
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else if (wb_new && !(wb_valid_reg && !wb_kill && !wb_full && !wb_alloc)) begin
      wb_valid_reg <= 1'b1;
    end else if (wb_kill || wb_full || wb_alloc) begin
      wb_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wb_new) begin
      wb_line_reg <= s_dec_fold;
      wb_data_reg <= s_dec_data;
    end
  end

  // A second write-back while one still waits is dropped
  wire wb_lost = wb_new & wb_valid_reg & ~wb_kill & ~wb_full & ~wb_alloc;

  // Forward launch and completion
  reg fwd_go_reg;
  reg [`SL_RQ_IDX_W-1:0] fwd_go_idx_reg;

  wire fwd_launch = rq_fwd_ready & fwd_free & fwd_launch_ok & ctrl_enable & ~(rq_fwd_scrub & dec_scrub);

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_go_reg     <= 1'b0;
      fwd_go_idx_reg <= {`SL_RQ_IDX_W{1'b0}};
    end else begin
      fwd_go_reg     <= fwd_launch;
      fwd_go_idx_reg <= rq_fwd_idx;
    end
  end

  // Copy writes
  //
  // A copy read's line is known at its final decode or when its forward
  // leaves the write-data buffer, and its copy write then takes the entry
  // reserved at the grant. The forwarded line goes into the old-line RAM like
  // a decoded one, so in a cycle with a decode the forwarded line waits one
  // cycle in a register. Decodes are never in consecutive cycles, so the next
  // cycle is free. Waiting for any decode rather than only for one that needs
  // the RAM keeps the requester lookup of the decode tag off the select of
  // the copy write's line, which feeds the write queue's line compare.
  wire fwd_copy = fwd_valid & (rq_fwd_done_port == `SL_REQ_COPY);
  wire copy_dec = dec_copy & rq_dec_final;
  wire copy_fwd_wait = fwd_copy & s_dec_valid;
  wire copy_fwd_now = fwd_copy & ~s_dec_valid;

  reg cfwd_valid_reg;
  reg [`SL_REP_WIN_W-1:0] cfwd_slot_reg;
  reg cfwd_poison_reg;
  reg [`SL_MASK_W-1:0] cfwd_mask_reg;
  reg [`SL_LINE_W-1:0] cfwd_data_reg;

  always @(posedge clk) begin
    if (!rst_n) cfwd_valid_reg <= 1'b0;
    else cfwd_valid_reg <= copy_fwd_wait;
  end

  always @(posedge clk) begin
    if (copy_fwd_wait) begin
      cfwd_slot_reg   <= rq_fwd_done_slot[`SL_REP_WIN_W-1:0];
      cfwd_poison_reg <= fwd_poison;
      cfwd_mask_reg   <= fwd_mask;
      cfwd_data_reg   <= fwd_data;
    end
  end

  assign cp_ins = copy_dec | copy_fwd_now | cfwd_valid_reg;
  wire [`SL_REP_WIN_W-1:0] cp_slot = s_dec_valid ? rq_dec_slot[`SL_REP_WIN_W-1:0] :
                                     (cfwd_valid_reg ? cfwd_slot_reg :
                                      rq_fwd_done_slot[`SL_REP_WIN_W-1:0]);
  wire cp_poison = s_dec_valid ? dec_lost : (cfwd_valid_reg ? cfwd_poison_reg : fwd_poison);

  // Bytes of the copied line that hold good data: all of a clean decode,
  // none of a lost one, and the byte mask of the entry a forward came from
  wire [`SL_MASK_W-1:0] cp_mask = s_dec_valid ? {`SL_MASK_W{~dec_lost}} :
                                  (cfwd_valid_reg ? cfwd_mask_reg : fwd_mask);
  wire [`SL_LINE_W-1:0] cp_data = s_dec_valid ? s_dec_data :
                                  (cfwd_valid_reg ? cfwd_data_reg : fwd_data);

  // Bank state of every window entry's destination, selected late by the slot
  reg [2*`SL_REP_WIN-1:0] dst_state;
  integer d;

  always @* begin
    for (d = 0; d < `SL_REP_WIN; d = d + 1) begin
      dst_state[2*d+:2] = bank_look(
        s_copy_dst_bank[d*`SL_BANK_W+:`SL_BANK_W],
        s_copy_dst_row[d*`SL_ROW_W+:`SL_ROW_W],
        last_act_reg,
        last_pre_reg,
        last_bank_reg,
        last_row_reg,
        open_valid_reg,
        open_row_reg
      );
    end
  end

  wire [1:0] cp_state = dst_state[2*cp_slot+:2];

  // Reserved entries, from each copy read's insert to its copy write
  assign ins_copy = ins_read & (s_ins_port == `SL_REQ_COPY);

  // Whether any copy write is due is kept in a register of its own, because it
  // masks the write queue's free entries ahead of its priority search
  wire [`SL_REP_WIN_W:0] resv_next = resv_reg + {{`SL_REP_WIN_W{1'b0}}, ins_copy} -
      {{`SL_REP_WIN_W{1'b0}}, cp_ins};
  reg resv_any_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_reg     <= {(`SL_REP_WIN_W + 1) {1'b0}};
      resv_any_reg <= 1'b0;
    end else begin
      resv_reg     <= resv_next;
      resv_any_reg <= resv_next != {(`SL_REP_WIN_W + 1) {1'b0}};
    end
  end

  // Reads a copy write must wait for. Nothing but a copy reaches a
  // destination line while its copy runs, so the reads queued to it when the
  // copy read is inserted are all there will be. The line compare of the
  // read queue is free in that cycle, since it only serves write inserts.
  wire [`SL_REP_WIN_W-1:0] ins_copy_slot = s_ins_slot[`SL_REP_WIN_W-1:0];
  wire [`SL_FOLD_W-1:0] ins_copy_dst = {
    s_copy_dst_bank[ins_copy_slot*`SL_BANK_W+:`SL_BANK_W],
    s_copy_dst_row[ins_copy_slot*`SL_ROW_W+:`SL_ROW_W],
    s_copy_dst_col[ins_copy_slot*`SL_COL_W+:`SL_COL_W]
  };
  wire [`SL_FOLD_W-1:0] cam_line = ins_copy ? ins_copy_dst : ins_line;
  reg [`SL_REP_WIN*RN-1:0] copy_hold_reg;
  integer w;

  always @(posedge clk) begin
    for (w = 0; w < `SL_REP_WIN; w = w + 1) begin
      if (!rst_n) begin
        copy_hold_reg[w*RN+:RN] <= {RN{1'b0}};
      end else if (ins_copy && (ins_copy_slot == w[`SL_REP_WIN_W-1:0])) begin
        copy_hold_reg[w*RN+:RN] <= rq_cam_hold & ~rq_done_vec;
      end else begin
        copy_hold_reg[w*RN+:RN] <= copy_hold_reg[w*RN+:RN] & ~rq_done_vec;
      end
    end
  end

  wire [RN-1:0] cp_hold = copy_hold_reg[cp_slot*RN+:RN] & ~rq_done_vec;

  assign m_copy_done      = cp_ins;
  assign m_copy_done_slot = cp_slot;

  sl_sched_rq u_rq (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (now_reg),
      .stream_cap         (stream_cap),
      .be_cap             (be_cap),
      .ins_valid          (ins_read),
      .ins_port           (s_ins_port),
      .ins_stream         (s_ins_stream),
      .ins_bank           (s_ins_bank),
      .ins_row            (s_ins_row),
      .ins_col            (s_ins_col),
      .ins_slot           (s_ins_slot),
      .ins_fwd            (wq_ins_fwd),
      .ins_src            (wq_ins_src),
      .ins_open           (ins_state[1]),
      .ins_hit            (ins_state[0]),
      .free_idx           (rq_free_idx),
      .full               (rq_full),
      .empty              (rq_empty),
      .valid_vec          (rq_valid_vec),
      .cam_line           (cam_line),
      .cam_hold           (rq_cam_hold),
      .hold_set           (wq_ins_alloc),
      .rd_issue           (rd_issue),
      .rd_issue_idx       (issue_idx),
      .last_act           (last_act_reg),
      .last_pre           (last_pre_reg),
      .last_bank          (last_bank_reg),
      .last_row           (last_row_reg),
      .dec_valid          (dec_rq),
      .dec_idx            (s_dec_tag[`SL_RQ_IDX_W-1:0]),
      .dec_bad            (dec_bad),
      .retry_en           (retry_en),
      .retry_hold         (retry_hold),
      .retry_paused_reg   (rq_retry_paused),
      .retry_rh_reg       (rq_retry_rh),
      .dec_port           (rq_dec_port),
      .dec_slot           (rq_dec_slot),
      .dec_scrub          (rq_dec_scrub),
      .dec_retried        (rq_dec_retried),
      .dec_final          (rq_dec_final),
      .dec_expected       (rq_dec_expected),
      .done_vec           (rq_done_vec),
      .wq_merged          (wq_merged_vec),
      .fwd_ready          (rq_fwd_ready),
      .fwd_idx            (rq_fwd_idx),
      .fwd_src            (rq_fwd_src),
      .fwd_scrub          (rq_fwd_scrub),
      .fwd_launch         (fwd_launch),
      .fwd_done           (fwd_go_reg),
      .fwd_done_idx       (fwd_go_idx_reg),
      .fwd_done_port      (rq_fwd_done_port),
      .fwd_done_slot      (rq_fwd_done_slot),
      .fwd_done_scrub     (rq_fwd_done_scrub),
      .agg_set            (agg_rq),
      .agg_set_idx        (agg_idx),
      .rh_agg_valid       (rh_agg_valid),
      .vr_valid           (s_vr_valid),
      .vr_hot             (s_vr_hot),
      .row_live           (row_live),
      .row_live_bank      (row_live_bank),
      .row_live_act       (row_live_act),
      .bank_act_ok        (bank_act_ok & ~act_hold_reg),
      .bank_act_held      (act_hold_reg),
      .bank_rd_ok         (bank_rd_ok),
      .bank_pre_ok        (bank_pre_ok),
      .bank_block         (queue_block),
      .bank_refresh       (refresh_wait_reg),
      .bank_hit           (rq_hit_bank | wq_hit_bank),
      .bank_agg_passed    (agg_passed_reg),
      .bank_agg_full      (agg_full_reg),
      .bank_rd_near       (bank_rd_near),
      .wr_keep            (xq_rq_wr_keep),
      .wr_aged            (xq_rq_wr_aged),
      .col_cand           (rq_col_cand),
      .drain_keep         (rq_drain_keep),
      .row_cand           (rq_row_cand),
      .beaten_by          (rq_beaten_by),
      .retried_vec        (rq_retried_vec),
      .bank_flat          (rq_bank_flat),
      .row_flat           (rq_row_flat),
      .col_flat           (rq_col_flat),
      .open_vec           (rq_open_vec),
      .exempt_vec         (rq_exempt_vec),
      .hit_bank_reg       (rq_hit_bank),
      .stream_bank_reg    (rq_stream_bank),
      .read_pending_reg   (rq_read_pending),
      .aged_pending_reg   (rq_aged_pending),
      .urgent_pending_reg (rq_urgent_pending),
      .be_aged_pending_reg(rq_be_aged_pending),
      .urgent_bank_reg    (rq_urgent_bank),
      .urgent_held_reg    (rq_urgent_held),
      .vr_clear_reg       (rq_vr_clear),
      .drain_end          (drain_reg & drain_stop),
      .after_drain_reg    (rq_after_drain),
      .be_after_drain_reg (rq_be_after_drain),
      .count              (rq_count),
      .ins_vec            (rq_ins_hot),
      .ins_same           (rq_ins_same),
      .pre_holder         (rq_pre_holder),
      .row_need           (rq_row_need)
  );

  sl_sched_wq u_wq (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now_reg),
      .wr_cap          (wr_cap),
      .drain           (drain_reg),
      .ins_valid       (s_ins_valid),
      .ins_write       (s_ins_write),
      .ins_port        (s_ins_port),
      .ins_bank        (s_ins_bank),
      .ins_row         (s_ins_row),
      .ins_col         (s_ins_col),
      .ins_mask        (s_ins_mask),
      .ins_open        (ins_state[1]),
      .ins_hit         (ins_state[0]),
      .ins_hold        (rq_cam_hold & ~rq_done_vec),
      .ins_fwd         (wq_ins_fwd),
      .ins_src         (wq_ins_src),
      .ins_coalesce    (wq_ins_coalesce),
      .ins_alloc       (wq_ins_alloc),
      .ins_widx        (wq_ins_widx),
      .wb_line         (wb_line_reg),
      .wb_conflict     (wq_wb_conflict),
      .wb_alloc        (wb_alloc),
      .wb_open         (wb_state[1]),
      .wb_hit          (wb_state[0]),
      .free_idx        (wq_free_idx),
      .count           (wq_count),
      .empty           (wq_empty),
      .cp_armed        (resv_any_reg),
      .cp_valid        (cp_ins),
      .cp_dst_bank     (s_copy_dst_bank),
      .cp_dst_row      (s_copy_dst_row),
      .cp_dst_col      (s_copy_dst_col),
      .cp_slot         (cp_slot),
      .cp_poison       (cp_poison),
      .cp_mask         (cp_mask),
      .cp_hold         (cp_hold),
      .cp_open         (cp_state[1]),
      .cp_hit          (cp_state[0]),
      .cp_idx          (wq_cp_idx),
      .cp_room         (wq_cp_room),
      .wr_issue        (wr_issue),
      .wr_issue_idx    (issue_idx[`SL_WQ_IDX_W-1:0]),
      .rmw_issue       (rmw_issue),
      .rmw_issue_idx   (issue_idx[`SL_WQ_IDX_W-1:0]),
      .last_act        (last_act_reg),
      .last_pre        (last_pre_reg),
      .last_bank       (last_bank_reg),
      .last_row        (last_row_reg),
      .rmw_dec         (dec_rmw),
      .rmw_dec_idx     (s_dec_tag[`SL_WQ_IDX_W-1:0]),
      .rmw_dec_bad     (dec_lost),
      .rmw_dec_port    (wq_rmw_port),
      .rmw_dec_expected(wq_rmw_expected),
      .rq_done         (rq_done_vec),
      .fwd_dec         (fwd_launch),
      .fwd_dec_idx     (rq_fwd_src),
      .data_read       (wr_read),
      .data_read_idx   (wr_read_idx),
      .look_idx        (rq_fwd_src),
      .look_mask       (wq_look_mask),
      .look_poison     (wq_look_poison),
      .look_fold       (wq_look_fold),
      .read_mask       (wq_read_mask),
      .read_poison     (wq_read_poison),
      .agg_set         (agg_wq),
      .agg_set_idx     (agg_idx[`SL_WQ_IDX_W-1:0]),
      .rh_agg_valid    (rh_agg_valid),
      .row_live        (row_live),
      .row_live_bank   (row_live_bank),
      .row_live_act    (row_live_act),
      .free_valid_reg  (wq_free_valid),
      .free_port_reg   (wq_free_port),
      .bank_act_ok     (bank_act_ok & ~act_hold_reg),
      .bank_rd_ok      (bank_rd_ok),
      .bank_wr_ok      (bank_wr_ok),
      .bank_pre_ok     (bank_pre_ok),
      .bank_block      (queue_block),
      .bank_refresh    (refresh_wait_reg),
      .bank_urgent     (rq_urgent_bank),
      .hold            (retry_hold),
      .bank_hit        (rq_hit_bank | wq_hit_bank),
      .rd_keep         (xq_wq_rd_keep),
      .rd_wait         (xq_wq_rd_wait),
      .col_wr          (wq_col_wr),
      .col_rmw         (wq_col_rmw),
      .row_w           (wq_row),
      .older           (wq_older),
      .bank_flat       (wq_bank_flat),
      .row_flat        (wq_row_flat),
      .col_flat        (wq_col_flat),
      .open_vec        (wq_open_vec),
      .merged_vec      (wq_merged_vec),
      .unmerged_vec    (wq_unmerged_vec),
      .aged_vec        (wq_aged_vec),
      .hit_bank_reg    (wq_hit_bank),
      .issuable_reg    (wq_issuable),
      .work_reg        (wq_work),
      .aged_write_reg  (wq_aged_write),
      .host_write      (wq_host_write),
      .cp_take         (wq_cp_take),
      .drain_hit       (wq_drain_hit),
      .aged_pending    (wq_aged_pending)
  );

  sl_sched_xq u_xq (
      .clk            (clk),
      .rst_n          (rst_n),
      .rq_ins         (rq_ins_hot),
      .ins_bank       (s_ins_bank),
      .rq_ins_same    (rq_ins_same),
      .wq_host_write  (wq_host_write),
      .wq_cp_take     (wq_cp_take),
      .ins_write      (ins_wr),
      .wb_bank        (wb_line_reg[`SL_FOLD_W-1-:`SL_BANK_W]),
      .cp_dst_bank    (s_copy_dst_bank),
      .cp_slot        (cp_slot),
      .rq_bank_flat   (rq_bank_flat),
      .wq_bank_flat   (wq_bank_flat),
      .wq_drain_hit   (wq_drain_hit),
      .wq_aged_pending(wq_aged_pending),
      .rq_pre_holder  (rq_pre_holder),
      .rq_row_need    (rq_row_need),
      .rq_wr_keep_reg (xq_rq_wr_keep),
      .rq_wr_aged_reg (xq_rq_wr_aged),
      .wq_rd_keep_reg (xq_wq_rd_keep),
      .wq_rd_wait_reg (xq_wq_rd_wait)
  );

  sl_sched_wbuf u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_wl        (cfg_wl),
      .ins_wr        (ins_wr & (wq_ins_coalesce | wq_ins_alloc)),
      .ins_idx       (wq_ins_widx),
      .ins_data      (s_ins_data),
      .ins_mask      (s_ins_mask),
      .old_wr        (dec_rmw | wb_alloc | cp_ins),
      .old_idx       (dec_rmw ? s_dec_tag[`SL_WQ_IDX_W-1:0] : (cp_ins ? wq_cp_idx : wq_free_idx)),
      .old_data      (dec_rmw ? s_dec_data : (cp_ins ? cp_data : wb_data_reg)),
      .wr_issue      (wr_issue),
      .wr_issue_idx  (issue_idx[`SL_WQ_IDX_W-1:0]),
      .wr_room       (wr_room),
      .wr_read       (wr_read),
      .wr_read_idx   (wr_read_idx),
      .read_mask     (wq_read_mask),
      .read_poison   (wq_read_poison),
      .look_mask     (wq_look_mask),
      .look_poison   (wq_look_poison),
      .look_fold     (wq_look_fold),
      .fwd_start     (fwd_launch),
      .fwd_idx       (rq_fwd_src),
      .fwd_free      (fwd_free),
      .fwd_valid_reg (fwd_valid),
      .fwd_data      (fwd_data),
      .fwd_mask      (fwd_mask),
      .fwd_poison    (fwd_poison),
      .m_wdata_valid (m_wdata_valid),
      .m_wdata_half  (m_wdata_half),
      .m_wdata       (m_wdata),
      .m_wdata_fold  (m_wdata_fold),
      .m_wdata_poison(m_wdata_poison),
      .empty         (wbuf_empty)
  );

  sl_sched_rtn u_rtn (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_push     (dec_host_done),
      .dec_port     (rq_dec_port),
      .dec_slot     (rq_dec_slot),
      .dec_data     (s_dec_data),
      .dec_resp     (dec_lost ? `SL_RESP_SLVERR : `SL_RESP_OKAY),
      .fwd_push     (fwd_valid & ~rq_fwd_done_scrub & ~fwd_copy),
      .fwd_port     (rq_fwd_done_port),
      .fwd_slot     (rq_fwd_done_slot),
      .fwd_data     (fwd_data),
      .fwd_resp     (fwd_poison ? `SL_RESP_SLVERR : `SL_RESP_OKAY),
      .fwd_in_flight(fwd_go_reg),
      .fwd_launch_ok(fwd_launch_ok),
      .m_rtn_valid  (m_rtn_valid),
      .m_rtn_ready  (m_rtn_ready),
      .m_rtn_port   (m_rtn_port),
      .m_rtn_slot   (m_rtn_slot),
      .m_rtn_data   (m_rtn_data),
      .m_rtn_resp   (m_rtn_resp),
      .overflow     (rtn_overflow),
      .skid_valid   (rtn_skid_valid),
      .empty        (rtn_empty)
  );

  // Repair sequence on a held rank
  //
  // A hold first lets every request that was queued to the rank when it rose
  // leave the queues, with the rank still running. A PPR row is served from
  // its staging row by then, so a read still queued to the row itself would
  // otherwise issue after the sequence and read a row whose contents the
  // repair left undefined. Then the rank is blocked like a maintenance area,
  // its open banks are closed, maintenance already running on it finishes,
  // and the rank is quiet until the hold drops. A rank in self-refresh gets
  // quiet only after its SRX, which the hold lets through. The step commands
  // take the maintenance port of the pick ahead of the maintenance unit.
  // Forced refresh of the rank goes on through the drain and stops from the
  // closing, which m_ref_hold tells the refresh unit.
  localparam [2:0] PS_IDLE = 3'd0;
  localparam [2:0] PS_SNAP = 3'd1;
  localparam [2:0] PS_DRAIN = 3'd2;
  localparam [2:0] PS_CLOSE = 3'd3;
  localparam [2:0] PS_QUIET = 3'd4;
  localparam BANKS_PER_RANK = `SL_NUM_BANKS / `SL_NUM_RANKS;

  // Read-queue entries inserted and leaving in this cycle
  wire [RN-1:0] rq_ins_vec = (ins_read & ~rq_full) ? ({{(RN - 1) {1'b0}}, 1'b1} << rq_free_idx) :
                                                     {RN{1'b0}};
  wire [RN-1:0] rq_gone_vec = rq_done_vec |
                              (fwd_go_reg ? ({{(RN - 1) {1'b0}}, 1'b1} << fwd_go_idx_reg) : {RN{1'b0}});

  // Scrub reads in the read queue, and those a copy read of their line has
  // inserted behind, whose write-back is dropped at their decode
  reg [RN-1:0] scrub_live_reg;
  reg [RN-1:0] scrub_cancel_reg;
  wire [RN-1:0] scrub_src_hit;
  wire ins_scrub = ins_read & (s_ins_port == `SL_REQ_SCRUB);

  genvar scrub_entry;
  generate
    for (scrub_entry = 0; scrub_entry < RN; scrub_entry = scrub_entry + 1) begin : g_scrub
      assign scrub_src_hit[scrub_entry] = scrub_live_reg[scrub_entry] & (ins_line == {
        rq_bank_flat[scrub_entry*`SL_BANK_W+:`SL_BANK_W],
        rq_row_flat[scrub_entry*`SL_ROW_W+:`SL_ROW_W],
        rq_col_flat[scrub_entry*`SL_COL_W+:`SL_COL_W]
      });
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_live_reg   <= {RN{1'b0}};
      scrub_cancel_reg <= {RN{1'b0}};
    end else begin
      scrub_live_reg <= (scrub_live_reg & ~rq_gone_vec) | (ins_scrub ? rq_ins_vec : {RN{1'b0}});
      scrub_cancel_reg <= (scrub_cancel_reg & ~rq_gone_vec) | (ins_copy ? scrub_src_hit : {RN{1'b0}});
    end
  end

  assign wb_skip = scrub_cancel_reg[s_dec_tag[`SL_RQ_IDX_W-1:0]];

  reg [2:0] ppr_state_reg;
  reg [2:0] ppr_state_next;
  reg [`SL_RANK_W-1:0] ppr_rank_reg;
  reg [RN-1:0] ppr_rq_wait_reg;
  reg [WN-1:0] ppr_wq_wait_reg;
  reg [`SL_NUM_BANKS-1:0] ppr_block_reg;
  reg [`SL_NUM_RANKS-1:0] ppr_block_rise_reg;
  reg ppr_sel_reg;
  reg ppr_step_sel_reg;
  reg ppr_step_done_reg;
  reg [`SL_DFI_PAYLOAD_W-1:0] ppr_payload_reg;

  wire [RN-1:0] rq_rank_vec;
  wire [WN-1:0] wq_rank_vec;
  wire [`SL_NUM_BANKS-1:0] ppr_rank_banks;

  genvar entry;
  generate
    for (entry = 0; entry < RN; entry = entry + 1) begin : g_rq_rank
      assign rq_rank_vec[entry] = rq_bank_flat[entry*`SL_BANK_W+`SL_BANK_RANK] == ppr_rank_reg;
    end
    for (entry = 0; entry < WN; entry = entry + 1) begin : g_wq_rank
      assign wq_rank_vec[entry] = wq_bank_flat[entry*`SL_BANK_W+`SL_BANK_RANK] == ppr_rank_reg;
    end
    for (entry = 0; entry < `SL_NUM_BANKS; entry = entry + 1) begin : g_ppr_bank
      localparam [`SL_BANK_W-1:0] BANK = entry;
      assign ppr_rank_banks[entry] = BANK[`SL_BANK_RANK] == ppr_rank_reg;
    end
  endgenerate

  wire [`SL_NUM_BANKS-1:0] ppr_open = ppr_rank_banks & open_now;
  wire [`SL_NUM_BANKS-1:0] ppr_close_set = ppr_open & bank_pre_ok;
  wire [`SL_NUM_BANKS-1:0] ppr_close_hot;
  wire [`SL_BANK_W-1:0] ppr_close_bank;
  wire ppr_close_any;

  sl_lowest_one #(
      .WIDTH  (`SL_NUM_BANKS),
      .INDEX_W(`SL_BANK_W)
  ) u_ppr_close (
      .vec   (ppr_close_set),
      .onehot(ppr_close_hot),
      .index (ppr_close_bank),
      .valid (ppr_close_any)
  );

  wire unused_ppr_close = &{1'b0, ppr_close_hot};

  // A forced REF of the rank is served before the closing. Withheld from
  // there, it would wait through the closing and the room check with the
  // debit already at the cap, and a second interval step could pass it. A
  // refresh late in the drain leaves the rank busy for tRFC, so the rank is
  // quiet only once a rank-wide command is legal again, and the sequence's
  // first command and the start checks do not carry that wait.
  wire ppr_ref_forced = s_ref_valid & s_ref_force & (s_ref_cmd == `SL_CMD_REF) &
                        (s_ref_rank == ppr_rank_reg);

  always @* begin
    ppr_state_next = ppr_state_reg;
    case (ppr_state_reg)
      PS_IDLE: if (s_ppr_hold) ppr_state_next = PS_SNAP;
      PS_SNAP: ppr_state_next = PS_DRAIN;
      PS_DRAIN:
      if (~|ppr_rq_wait_reg && ~|ppr_wq_wait_reg && !ppr_ref_forced) ppr_state_next = PS_CLOSE;
      PS_CLOSE:
      if (~|ppr_open && !maint_busy && !ppr_sel_reg && ~|(maint_block & ppr_rank_banks) &&
          rank_ref_ok[ppr_rank_reg])
        ppr_state_next = PS_QUIET;
      default: ;
    endcase
    if (!s_ppr_hold) ppr_state_next = PS_IDLE;
  end

  // Once the queued requests have left, the rank's banks take no new ACT or
  // column command, also while the drain still waits for a forced REF. Only
  // the closing and the quiet phase hold the rank's refresh.
  wire ppr_drained = (ppr_state_next == PS_DRAIN) & ~|ppr_rq_wait_reg & ~|ppr_wq_wait_reg;
  wire ppr_closed = (ppr_state_next == PS_CLOSE) | (ppr_state_next == PS_QUIET);
  wire [`SL_NUM_BANKS-1:0] ppr_block_next =
      (ppr_closed | ppr_drained) ? ppr_rank_banks : {`SL_NUM_BANKS{1'b0}};
  reg ppr_ref_hold_reg;
  integer rank_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      ppr_state_reg      <= PS_IDLE;
      ppr_rank_reg       <= {`SL_RANK_W{1'b0}};
      ppr_rq_wait_reg    <= {RN{1'b0}};
      ppr_wq_wait_reg    <= {WN{1'b0}};
      ppr_block_reg      <= {`SL_NUM_BANKS{1'b0}};
      ppr_block_rise_reg <= {`SL_NUM_RANKS{1'b0}};
      ppr_ref_hold_reg   <= 1'b0;
    end else begin
      ppr_ref_hold_reg <= ppr_closed;
      ppr_state_reg <= ppr_state_next;
      if (ppr_state_reg == PS_IDLE) ppr_rank_reg <= s_ppr_rank;
      if (ppr_state_reg == PS_SNAP) begin
        ppr_rq_wait_reg <= rq_valid_vec & ~rq_gone_vec & rq_rank_vec;
        ppr_wq_wait_reg <= (wq_merged_vec | wq_unmerged_vec) & wq_rank_vec;
      end else begin
        ppr_rq_wait_reg <= ppr_rq_wait_reg & ~rq_gone_vec;
        ppr_wq_wait_reg <= ppr_wq_wait_reg & (wq_merged_vec | wq_unmerged_vec);
      end
      ppr_block_reg <= ppr_block_next;
      for (rank_index = 0; rank_index < `SL_NUM_RANKS; rank_index = rank_index + 1) begin
        ppr_block_rise_reg[rank_index] <=
            |(ppr_block_next[rank_index*BANKS_PER_RANK+:BANKS_PER_RANK] &
              ~ppr_block_reg[rank_index*BANKS_PER_RANK+:BANKS_PER_RANK]);
      end
    end
  end

  // Refresh hold per rank, high in CLOSE and QUIET
  genvar hold_rank;
  generate
    for (hold_rank = 0; hold_rank < `SL_NUM_RANKS; hold_rank = hold_rank + 1) begin : g_ref_hold
      assign m_ref_hold[hold_rank] = ppr_ref_hold_reg & (ppr_rank_reg == hold_rank);
    end
  endgenerate

  // Maintenance of the held rank waits while it is closed and quiet
  wire ppr_gate = (ppr_state_reg == PS_CLOSE) | (ppr_state_reg == PS_QUIET);
  wire ref_offer = s_ref_valid &
                   ~(ppr_gate & (s_ref_rank == ppr_rank_reg) & (s_ref_cmd != `SL_CMD_SRX));
  wire rfm_offer = s_rfm_valid & ~(ppr_gate & (s_rfm_rank == ppr_rank_reg));
  wire vr_offer_rank = vr_offer & ~(ppr_gate & (s_vr_bank[`SL_BANK_RANK] == ppr_rank_reg));

  // Offers: closing PREs, then the step commands. A step's done comes back
  // in its issue cycle, and the sequencer may still show that step in the
  // cycle after, so no step is offered then.
  wire [`SL_BANK_W-1:0] ppr_step_bank = {ppr_rank_reg, s_ppr_bg, s_ppr_ba};
  reg ppr_step_ok;

  always @* begin
    case (s_ppr_cmd)
      `SL_CMD_MRW: ppr_step_ok = rank_ref_ok[ppr_rank_reg];
      `SL_CMD_ACT: ppr_step_ok = bank_act_ok[ppr_step_bank];
      `SL_CMD_PRE: ppr_step_ok = bank_pre_ok[ppr_step_bank];
      default:     ppr_step_ok = 1'b0;
    endcase
  end

  wire ppr_step_done = maint_taken & ppr_step_sel_reg;
  wire ppr_step_offer = (ppr_state_reg == PS_QUIET) & s_ppr_cmd_valid & ppr_step_ok &
                        ~ppr_step_done & ~ppr_step_done_reg;
  wire ppr_close_offer = (ppr_state_reg == PS_CLOSE) & ppr_block_reg[ppr_close_bank] & ppr_close_any;
  wire ppr_offer = ppr_step_offer | ppr_close_offer;

  always @(posedge clk) begin
    if (!rst_n) begin
      ppr_sel_reg       <= 1'b0;
      ppr_step_sel_reg  <= 1'b0;
      ppr_step_done_reg <= 1'b0;
    end else begin
      ppr_sel_reg       <= ppr_offer;
      ppr_step_sel_reg  <= ppr_step_offer;
      ppr_step_done_reg <= ppr_step_done;
    end
  end

  always @(posedge clk) begin
    ppr_payload_reg <= (s_ppr_cmd == `SL_CMD_MRW) ? s_ppr_payload : {`SL_DFI_PAYLOAD_W{1'b0}};
  end

  wire                     own_maint_valid;
  wire [`SL_DFI_CMD_W-1:0] own_maint_cmd;
  wire [   `SL_BANK_W-1:0] own_maint_bank;
  wire [    `SL_ROW_W-1:0] own_maint_row;
  wire                     own_maint_ab;
  wire                     own_maint_rank_wide;
  wire                     own_maint_urgent_area;

  assign maint_valid = ppr_offer | own_maint_valid;
  assign maint_cmd = ppr_step_offer ? s_ppr_cmd : (ppr_close_offer ? `SL_CMD_PRE : own_maint_cmd);
  assign maint_bank      = ppr_step_offer ? ppr_step_bank : (ppr_close_offer ? ppr_close_bank : own_maint_bank);
  assign maint_row       = ppr_step_offer ? s_ppr_row : (ppr_close_offer ? {`SL_ROW_W{1'b0}} : own_maint_row);
  assign maint_ab = ~ppr_offer & own_maint_ab;
  assign maint_rank_wide = ppr_offer ? (ppr_step_offer & (s_ppr_cmd == `SL_CMD_MRW)) : own_maint_rank_wide;
  assign maint_urgent_area = ~ppr_offer & own_maint_urgent_area;

  assign queue_block = maint_block | ppr_block_reg;
  assign queue_block_rise = maint_block_rise | ppr_block_rise_reg;

  assign m_ppr_quiet = ppr_state_reg == PS_QUIET;
  assign m_ppr_cmd_done = ppr_step_done;
  assign m_row_payload  = (ppr_step_done && (row_cmd == `SL_CMD_MRW)) ? ppr_payload_reg :
                                                                     {`SL_DFI_PAYLOAD_W{1'b0}};

  sl_sched_maint u_maint (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ref_valid    (ref_offer),
      .s_ref_cmd      (s_ref_cmd),
      .s_ref_ab       (s_ref_ab),
      .s_ref_rank     (s_ref_rank),
      .s_ref_ba       (s_ref_ba),
      .s_ref_force    (s_ref_force),
      .s_ref_done     (s_ref_done),
      .s_rfm_valid    (rfm_offer),
      .s_rfm_rank     (s_rfm_rank),
      .s_rfm_ba       (s_rfm_ba),
      .s_rfm_force    (s_rfm_force),
      .s_rfm_done     (s_rfm_done),
      .s_vr_valid     (vr_offer_rank),
      .s_vr_bank      (s_vr_bank),
      .s_vr_hot       (s_vr_hot),
      .s_vr_row       (s_vr_row),
      .s_vr_urgent    (|(vr_prefer_reg & s_vr_hot)),
      .s_vr_done      (s_vr_done),
      .bank_open      (open_now),
      .bank_act_ok    (bank_act_ok),
      .bank_pre_ok    (bank_pre_ok),
      .group_ref_ok   (group_ref_ok),
      .rank_ref_ok    (rank_ref_ok),
      .stream_bank    (rq_stream_bank),
      .urgent_bank    (rq_urgent_bank),
      .retry_wait     (retry_wait),
      .retry_wait_next(retry_wait_next),
      .retry_rh       (rq_retry_rh),
      .block          (maint_block),
      .block_rise_reg (maint_block_rise),
      .cmd_valid      (own_maint_valid),
      .cmd            (own_maint_cmd),
      .cmd_bank       (own_maint_bank),
      .cmd_row        (own_maint_row),
      .cmd_ab         (own_maint_ab),
      .cmd_rank_wide  (own_maint_rank_wide),
      .cmd_urgent_area(own_maint_urgent_area),
      .cmd_taken      (maint_taken & ~ppr_sel_reg),
      .busy           (maint_busy)
  );

  sl_sched_pick u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .drain_next     (drain_next),
      .urgent_wait    (rq_urgent_pending),
      .rq_col_cand    (rq_col_cand),
      .rq_drain_keep  (rq_drain_keep),
      .rq_row_cand    (rq_row_cand),
      .rq_beaten_by   (rq_beaten_by),
      .rq_retried     (rq_retried_vec),
      .rq_bank        (rq_bank_flat),
      .rq_row         (rq_row_flat),
      .rq_col         (rq_col_flat),
      .rq_open        (rq_open_vec),
      .rq_exempt      (rq_exempt_vec),
      .wq_col_wr      (wq_col_wr),
      .wq_col_rmw     (wq_col_rmw),
      .wq_row         (wq_row),
      .wq_older       (wq_older),
      .wq_bank        (wq_bank_flat),
      .wq_rowaddr     (wq_row_flat),
      .wq_col         (wq_col_flat),
      .wq_open        (wq_open_vec),
      .block_rise     (queue_block_rise),
      .rh_act_hold    (rh_act_hold),
      .rh_agg_valid   (rh_agg_valid),
      .rh_agg_row     (rh_agg_row),
      .wr_room        (wr_room),
      .maint_valid    (maint_valid),
      .maint_cmd      (maint_cmd),
      .maint_bank     (maint_bank),
      .maint_row      (maint_row),
      .maint_ab       (maint_ab),
      .maint_rank_wide(maint_rank_wide),
      .maint_urgent   (maint_urgent_area),
      .maint_taken    (maint_taken),
      .row_valid      (row_valid),
      .row_cmd        (row_cmd),
      .row_bank       (row_bank),
      .row_row        (row_row),
      .row_ab         (row_ab),
      .agg_rq         (agg_rq),
      .agg_wq         (agg_wq),
      .agg_idx        (agg_idx),
      .col_valid      (col_valid),
      .col_cmd        (col_cmd),
      .col_bank       (col_bank),
      .col_row        (col_row),
      .col_col        (col_col),
      .col_tag        (col_tag),
      .rd_issue       (rd_issue),
      .wr_issue       (wr_issue),
      .rmw_issue      (rmw_issue),
      .retry_issue    (retry_issue),
      .issue_idx      (issue_idx),
      .row_live       (row_live),
      .row_live_bank  (row_live_bank),
      .row_live_act   (row_live_act)
  );

  // Issued commands
  assign m_row_valid = row_valid;
  assign m_row_cmd   = row_cmd;
  assign m_row_rank  = row_bank[`SL_BANK_RANK];
  assign m_row_bg    = row_bank[`SL_BANK_BG];
  assign m_row_ba    = row_bank[`SL_BANK_BA];
  assign m_row_row   = row_row;
  assign m_row_ab    = row_ab;

  assign m_col_valid = col_valid;
  assign m_col_cmd   = col_cmd;
  assign m_col_rank  = col_bank[`SL_BANK_RANK];
  assign m_col_bg    = col_bank[`SL_BANK_BG];
  assign m_col_ba    = col_bank[`SL_BANK_BA];
  assign m_col_col   = col_col;
  assign m_col_tag   = col_tag;
  assign m_col_fold  = col_valid ? {col_bank, col_row, col_col} : {`SL_FOLD_W{1'b0}};

  // Releases, events and write-back results
  reg [               1:0] rq_free_valid_reg;
  reg [  2*`SL_PORT_W-1:0] rq_free_port_reg;
  reg                      wq_alloc_reg;
  reg                      err_valid_reg;
  reg [ `SL_ECC_RES_W-1:0] err_type_reg;
  reg [    `SL_PORT_W-1:0] err_port_reg;
  reg                      err_retry_reg;
  reg                      err_final_reg;
  reg [    `SL_FOLD_W-1:0] err_fold_reg;
  reg [`SL_ERR_SYND_W-1:0] err_synd_reg;
  reg                      scrub_done_reg;
  reg                      swb_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_free_valid_reg <= 2'b00;
      rq_free_port_reg  <= {2 * `SL_PORT_W{1'b0}};
      wq_alloc_reg      <= 1'b0;
      err_valid_reg     <= 1'b0;
      err_type_reg      <= `SL_ECC_OK;
      err_port_reg      <= {`SL_PORT_W{1'b0}};
      err_retry_reg     <= 1'b0;
      err_final_reg     <= 1'b0;
      err_fold_reg      <= {`SL_FOLD_W{1'b0}};
      err_synd_reg      <= {`SL_ERR_SYND_W{1'b0}};
      scrub_done_reg    <= 1'b0;
      swb_drop_reg      <= 1'b0;
    end else begin
      rq_free_valid_reg <= {fwd_go_reg, dec_rq & rq_dec_final};
      rq_free_port_reg  <= {rq_fwd_done_port, rq_dec_port};
      wq_alloc_reg      <= wb_alloc;
      err_valid_reg     <= s_dec_valid & (s_dec_result != `SL_ECC_OK);
      err_type_reg      <= s_dec_result;
      err_port_reg      <= dec_rmw ? wq_rmw_port : rq_dec_port;
      err_retry_reg     <= dec_rq & rq_dec_retried;
      err_final_reg     <= ~dec_rq | rq_dec_final;
      err_fold_reg      <= s_dec_fold;
      err_synd_reg      <= s_dec_synd;
      scrub_done_reg    <= dec_scrub | (fwd_launch & rq_fwd_scrub);
      swb_drop_reg      <= wb_kill | wb_full | wb_lost | (wb_want & wb_skip);
    end
  end

  assign m_rq_free_valid  = rq_free_valid_reg;
  assign m_rq_free_port   = rq_free_port_reg;
  assign m_wq_free_valid  = wq_free_valid;
  assign m_wq_free_port   = wq_free_port;
  assign m_wq_alloc_valid = wq_alloc_reg;
  assign m_wq_alloc_port  = `SL_REQ_SCRUB;
  assign m_err_valid      = err_valid_reg;
  assign m_err_type       = err_type_reg;
  assign m_err_port       = err_port_reg;
  assign m_err_retry      = err_retry_reg;
  assign m_err_final      = err_final_reg;
  assign m_err_fold       = err_fold_reg;
  assign m_err_synd       = err_synd_reg;
  assign m_scrub_done     = scrub_done_reg;
  assign m_swb_drop       = swb_drop_reg;

  // Status read only by the bound checker, and reserved configuration bits
  wire unused_status = &{1'b0, cfg_sched0[31:22], cfg_sched0[15:14], cfg_sched0[7:6],
                         cfg_sched1[31:28], cfg_sched1[15:12], cfg_sched2[31:12], cfg_tim4[31:8],
                         cfg_ras[31:3], cfg_ras[1], rq_count, rq_dec_expected, rtn_overflow,
                         rtn_skid_valid, wq_aged_vec, wq_rmw_expected, wq_cp_room};

  assign idle = rq_empty & wq_empty & wbuf_empty & rtn_empty & ~wb_valid_reg & ~maint_busy &
                (ppr_state_reg == PS_IDLE) & ~cfwd_valid_reg & (resv_reg == {(`SL_REP_WIN_W + 1) {1'b0}}) &
                ~fwd_go_reg & ~|rq_free_valid_reg & ~wq_free_valid & ~wq_alloc_reg;

endmodule
