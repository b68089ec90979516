// Scheduler under proof and its environment
//
// Inserts keep to the credits the arbiter holds, decodes come back in RD order
// for RDs that were issued, and lines are restricted to two banks, two rows
// and two columns. Refresh, RFM and victim refresh requests are tied off.
// Configuration is chosen once and held, with a write latency of at least
// three cycles.

localparam RN = `SL_RQ_DEPTH;
localparam WN = `SL_WQ_DEPTH;
localparam DQ_DEPTH = 16;
localparam DQ_IDX_W = 4;

// Reset in the first cycle, then run
reg first_reg = 1'b1;

always @(posedge clk) first_reg <= 1'b0;

// Configuration and symbolic values, taken from free inputs in the first
// cycle and held. A register that only holds itself would be optimized into
// an undefined constant.
reg  [`SL_APB_DATA_W-1:0] cfg_sched0_reg;
reg  [`SL_APB_DATA_W-1:0] cfg_sched1_reg;
reg  [`SL_APB_DATA_W-1:0] cfg_sched2_reg;
reg  [`SL_APB_DATA_W-1:0] cfg_tim4_reg;
reg  [`SL_APB_DATA_W-1:0] cfg_ras_reg;
reg  [              31:0] any_a_reg;
reg  [              31:0] any_b_reg;

wire [`SL_APB_DATA_W-1:0] cfg_sched0 = first_reg ? cfg_sched0_in : cfg_sched0_reg;
wire [`SL_APB_DATA_W-1:0] cfg_sched1 = first_reg ? cfg_sched1_in : cfg_sched1_reg;
wire [`SL_APB_DATA_W-1:0] cfg_sched2 = first_reg ? cfg_sched2_in : cfg_sched2_reg;
wire [`SL_APB_DATA_W-1:0] cfg_tim4 = first_reg ? cfg_tim4_in : cfg_tim4_reg;
wire [`SL_APB_DATA_W-1:0] cfg_ras = first_reg ? cfg_ras_in : cfg_ras_reg;
wire [              31:0] held_a = first_reg ? any_a : any_a_reg;
wire [              31:0] held_b = first_reg ? any_b : any_b_reg;

always @(posedge clk) begin
  cfg_sched0_reg <= cfg_sched0;
  cfg_sched1_reg <= cfg_sched1;
  cfg_sched2_reg <= cfg_sched2;
  cfg_tim4_reg   <= cfg_tim4;
  cfg_ras_reg    <= cfg_ras;
  any_a_reg      <= held_a;
  any_b_reg      <= held_b;
end

// Decode queue of the environment: tag and the three free line bits of every RD
wire                      s_dec_valid;
wire [     `SL_TAG_W-1:0] s_dec_tag;
wire [    `SL_FOLD_W-1:0] s_dec_fold;
wire [  `SL_RQ_CNT_W-1:0] unused_rq_cnt;

wire                      m_col_valid;
wire [ `SL_DFI_CMD_W-1:0] m_col_cmd;
wire [     `SL_TAG_W-1:0] m_col_tag;
wire [    `SL_FOLD_W-1:0] m_col_fold;
wire                      m_row_valid;
wire [ `SL_DFI_CMD_W-1:0] m_row_cmd;
wire [               1:0] m_rq_free_valid;
wire [  2*`SL_PORT_W-1:0] m_rq_free_port;
wire                      m_wq_free_valid;
wire                      m_wq_alloc_valid;
wire                      m_rtn_valid;
wire [    `SL_PORT_W-1:0] m_rtn_port;
wire [`SL_RTN_SLOT_W-1:0] m_rtn_slot;
wire                      idle;

sl_sched u_sched (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_enable     (1'b1),
    .s_ins_valid     (ins_valid),
    .s_ins_write     (ins_write),
    .s_ins_port      (ins_port),
    .s_ins_stream    (ins_stream),
    .s_ins_bank      (ins_bank),
    .s_ins_row       (ins_row),
    .s_ins_col       (ins_col),
    .s_ins_slot      (ins_slot),
    .s_ins_mask      (ins_mask),
    .s_ins_data      ({`SL_LINE_W{1'b0}}),
    .s_copy_dst_bank ({`SL_REP_WIN * `SL_BANK_W{1'b0}}),
    .s_copy_dst_row  ({`SL_REP_WIN * `SL_ROW_W{1'b0}}),
    .s_copy_dst_col  ({`SL_REP_WIN * `SL_COL_W{1'b0}}),
    .m_copy_done     (),
    .m_copy_done_slot(),
    .m_rq_free_valid (m_rq_free_valid),
    .m_rq_free_port  (m_rq_free_port),
    .m_wq_free_valid (m_wq_free_valid),
    .m_wq_free_port  (),
    .m_wq_alloc_valid(m_wq_alloc_valid),
    .m_wq_alloc_port (),
    .bank_act_ok     (bank_act_ok),
    .bank_rd_ok      (bank_rd_ok),
    .bank_wr_ok      (bank_wr_ok),
    .bank_pre_ok     (bank_pre_ok),
    .bank_rd_near    (bank_rd_near),
    .group_ref_ok    (group_ref_ok),
    .rank_ref_ok     (rank_ref_ok),
    .m_row_valid     (m_row_valid),
    .m_row_cmd       (m_row_cmd),
    .m_row_rank      (),
    .m_row_bg        (),
    .m_row_ba        (),
    .m_row_row       (),
    .m_row_ab        (),
    .m_row_payload   (),
    .m_col_valid     (m_col_valid),
    .m_col_cmd       (m_col_cmd),
    .m_col_rank      (),
    .m_col_bg        (),
    .m_col_ba        (),
    .m_col_col       (),
    .m_col_tag       (m_col_tag),
    .m_col_fold      (m_col_fold),
    .m_wdata_valid   (),
    .m_wdata_half    (),
    .m_wdata         (),
    .m_wdata_fold    (),
    .m_wdata_poison  (),
    .s_dec_valid     (s_dec_valid),
    .s_dec_tag       (s_dec_tag),
    .s_dec_data      ({`SL_LINE_W{1'b0}}),
    .s_dec_result    (dec_result),
    .s_dec_synd      ({`SL_ERR_SYND_W{1'b0}}),
    .s_dec_fold      (s_dec_fold),
    .m_rtn_valid     (m_rtn_valid),
    .m_rtn_ready     (m_rtn_ready),
    .m_rtn_port      (m_rtn_port),
    .m_rtn_slot      (m_rtn_slot),
    .m_rtn_data      (),
    .m_rtn_resp      (),
    .m_err_valid     (),
    .m_err_type      (),
    .m_err_port      (),
    .m_err_retry     (),
    .m_err_final     (),
    .m_err_fold      (),
    .m_err_synd      (),
    .m_scrub_done    (),
    .m_swb_drop      (),
    .s_ref_valid     (1'b0),
    .s_ref_cmd       (`SL_CMD_REF),
    .s_ref_ab        (1'b0),
    .s_ref_rank      (1'b0),
    .s_ref_ba        (2'd0),
    .s_ref_force     (1'b0),
    .s_ref_done      (),
    .s_rfm_valid     (1'b0),
    .s_rfm_rank      (1'b0),
    .s_rfm_ba        (2'd0),
    .s_rfm_force     (1'b0),
    .s_rfm_done      (),
    .s_vr_valid      (1'b0),
    .s_vr_bank       ({`SL_BANK_W{1'b0}}),
    .s_vr_row        ({`SL_ROW_W{1'b0}}),
    .s_vr_done       (),
    .rh_act_hold     (rh_act_hold),
    .rh_agg_valid    (rh_agg_valid),
    .rh_agg_row      ({`SL_NUM_BANKS * `SL_ROW_W{1'b0}}),
    .m_vr_prefer     (),
    .s_ppr_hold      (1'b0),
    .s_ppr_rank      (1'b0),
    .m_ppr_quiet     (),
    .s_ppr_cmd_valid (1'b0),
    .s_ppr_cmd       (`SL_CMD_NOP),
    .s_ppr_bg        ({`SL_BG_W{1'b0}}),
    .s_ppr_ba        ({`SL_BA_W{1'b0}}),
    .s_ppr_row       ({`SL_ROW_W{1'b0}}),
    .s_ppr_payload   ({`SL_DFI_PAYLOAD_W{1'b0}}),
    .m_ppr_cmd_done  (),
    .cfg_sched0      (cfg_sched0),
    .cfg_sched1      (cfg_sched1),
    .cfg_sched2      (cfg_sched2),
    .cfg_tim4        (cfg_tim4),
    .cfg_ras         (cfg_ras),
    .idle            (idle)
);

always @(*) begin
  if (first_reg) begin
    assume (!rst_n);
  end else begin
    assume (rst_n);
  end
end

// Inserts within the credits: read entries come back through the read
// releases, write entries through the write releases, and a scrub write-back
// takes one
localparam CRED_W = 6;
reg  [CRED_W-1:0] rq_used_reg;
reg  [CRED_W-1:0] wq_used_reg;
wire              ins_read = ins_valid && !ins_write;
wire              ins_wr = ins_valid && ins_write;

always @(posedge clk) begin
  if (!rst_n) begin
    rq_used_reg <= {CRED_W{1'b0}};
    wq_used_reg <= {CRED_W{1'b0}};
  end else begin
    rq_used_reg <= rq_used_reg + ins_read - m_rq_free_valid[0] - m_rq_free_valid[1];
    wq_used_reg <= wq_used_reg + ins_wr + m_wq_alloc_valid - m_wq_free_valid;
  end
end

always @(*) begin
  if (ins_read) assume (rq_used_reg < RN);
  if (ins_wr) assume (wq_used_reg < WN);
  assume (ins_port != `SL_REQ_NONE);
  if (ins_wr) assume (ins_port != `SL_REQ_SCRUB && ins_mask != {`SL_MASK_W{1'b0}});
  assume (ins_bank[`SL_BANK_W-1:1] == 0);
  assume (ins_row[`SL_ROW_W-1:1] == 0);
  assume (ins_col[`SL_COL_W-1:1] == 0);
  if (!rst_n) assume (!ins_valid);
  assume (cfg_tim4[`SL_TIM4_WL] >= 8'd3);
end

// RDs come back decoded in issue order
reg  [`SL_TAG_W+2:0] dq_reg                                            [0:DQ_DEPTH-1];
reg  [ DQ_IDX_W-1:0] dq_wr_reg;
reg  [ DQ_IDX_W-1:0] dq_rd_reg;
reg  [   DQ_IDX_W:0] dq_count_reg;
wire                 rd_cmd = m_col_valid && (m_col_cmd == `SL_CMD_RD);
wire [`SL_TAG_W+2:0] dq_head = dq_reg[dq_rd_reg];

assign s_dec_valid = dec_go && (dq_count_reg != 0);
assign s_dec_tag = dq_head[`SL_TAG_W+2:3];
assign s_dec_fold = {
  {(`SL_BANK_W - 1) {1'b0}},
  dq_head[2],
  {(`SL_ROW_W - 1) {1'b0}},
  dq_head[1],
  {(`SL_COL_W - 1) {1'b0}},
  dq_head[0]
};

always @(posedge clk) begin
  if (!rst_n) begin
    dq_wr_reg    <= {DQ_IDX_W{1'b0}};
    dq_rd_reg    <= {DQ_IDX_W{1'b0}};
    dq_count_reg <= {(DQ_IDX_W + 1) {1'b0}};
  end else begin
    if (rd_cmd) begin
      dq_reg[dq_wr_reg] <= {
        m_col_tag, m_col_fold[`SL_FOLD_W-`SL_BANK_W], m_col_fold[`SL_COL_W], m_col_fold[0]
      };
      dq_wr_reg <= dq_wr_reg + 1'b1;
    end
    if (s_dec_valid) dq_rd_reg <= dq_rd_reg + 1'b1;
    dq_count_reg <= dq_count_reg + rd_cmd - s_dec_valid;
  end
end

always @(*) begin
  if (rst_n) begin
    a_dq_room : assert (dq_count_reg < DQ_DEPTH);
  end
end

// The return crossbar holds a line back for at most one cycle, because its
// priority turns at every clash
reg rtn_held_reg;

always @(posedge clk) begin
  if (!rst_n) rtn_held_reg <= 1'b0;
  else rtn_held_reg <= m_rtn_valid && !m_rtn_ready;
end

always @(*) begin
  if (rtn_held_reg) assume (m_rtn_ready);
end
