// Writes the ports of a scheduler once a cycle, for a replay on another simulator
`include "sl_defs.vh"
`include "sl_sched_io_fields.svh"

module sl_sched_io_dump (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,
    input wire s_ins_valid,
    input wire s_ins_write,
    input wire [`SL_PORT_W-1:0] s_ins_port,
    input wire s_ins_stream,
    input wire [`SL_BANK_W-1:0] s_ins_bank,
    input wire [`SL_ROW_W-1:0] s_ins_row,
    input wire [`SL_COL_W-1:0] s_ins_col,
    input wire [`SL_RTN_SLOT_W-1:0] s_ins_slot,
    input wire [`SL_MASK_W-1:0] s_ins_mask,
    input wire [`SL_LINE_W-1:0] s_ins_data,
    input wire [`SL_REP_WIN*`SL_BANK_W-1:0] s_copy_dst_bank,
    input wire [`SL_REP_WIN*`SL_ROW_W-1:0] s_copy_dst_row,
    input wire [`SL_REP_WIN*`SL_COL_W-1:0] s_copy_dst_col,
    input wire [`SL_NUM_BANKS-1:0] bank_act_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_rd_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_wr_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_pre_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_rd_near,
    input wire [`SL_NUM_SB-1:0] group_ref_ok,
    input wire [`SL_NUM_RANKS-1:0] rank_ref_ok,
    input wire s_dec_valid,
    input wire [`SL_TAG_W-1:0] s_dec_tag,
    input wire [`SL_LINE_W-1:0] s_dec_data,
    input wire [`SL_ECC_RES_W-1:0] s_dec_result,
    input wire [`SL_ERR_SYND_W-1:0] s_dec_synd,
    input wire [`SL_FOLD_W-1:0] s_dec_fold,
    input wire m_rtn_ready,
    input wire s_ref_valid,
    input wire [`SL_DFI_CMD_W-1:0] s_ref_cmd,
    input wire s_ref_ab,
    input wire [`SL_RANK_W-1:0] s_ref_rank,
    input wire [`SL_BA_W-1:0] s_ref_ba,
    input wire s_ref_force,
    input wire s_rfm_valid,
    input wire [`SL_RANK_W-1:0] s_rfm_rank,
    input wire [`SL_BA_W-1:0] s_rfm_ba,
    input wire s_rfm_force,
    input wire s_vr_valid,
    input wire [`SL_BANK_W-1:0] s_vr_bank,
    input wire [`SL_ROW_W-1:0] s_vr_row,
    input wire [`SL_NUM_BANKS-1:0] rh_act_hold,
    input wire [`SL_NUM_BANKS-1:0] rh_agg_valid,
    input wire [`SL_NUM_BANKS*`SL_ROW_W-1:0] rh_agg_row,
    input wire s_ppr_hold,
    input wire [`SL_RANK_W-1:0] s_ppr_rank,
    input wire s_ppr_cmd_valid,
    input wire [`SL_DFI_CMD_W-1:0] s_ppr_cmd,
    input wire [`SL_BG_W-1:0] s_ppr_bg,
    input wire [`SL_BA_W-1:0] s_ppr_ba,
    input wire [`SL_ROW_W-1:0] s_ppr_row,
    input wire [`SL_DFI_PAYLOAD_W-1:0] s_ppr_payload,
    input wire [`SL_APB_DATA_W-1:0] cfg_sched0,
    input wire [`SL_APB_DATA_W-1:0] cfg_sched1,
    input wire [`SL_APB_DATA_W-1:0] cfg_sched2,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim4,
    input wire [`SL_APB_DATA_W-1:0] cfg_ras,
    input wire m_copy_done,
    input wire [`SL_REP_WIN_W-1:0] m_copy_done_slot,
    input wire [1:0] m_rq_free_valid,
    input wire [2*`SL_PORT_W-1:0] m_rq_free_port,
    input wire m_wq_free_valid,
    input wire [`SL_PORT_W-1:0] m_wq_free_port,
    input wire m_wq_alloc_valid,
    input wire [`SL_PORT_W-1:0] m_wq_alloc_port,
    input wire m_row_valid,
    input wire [`SL_DFI_CMD_W-1:0] m_row_cmd,
    input wire [`SL_RANK_W-1:0] m_row_rank,
    input wire [`SL_BG_W-1:0] m_row_bg,
    input wire [`SL_BA_W-1:0] m_row_ba,
    input wire [`SL_ROW_W-1:0] m_row_row,
    input wire m_row_ab,
    input wire [`SL_DFI_PAYLOAD_W-1:0] m_row_payload,
    input wire m_col_valid,
    input wire [`SL_DFI_CMD_W-1:0] m_col_cmd,
    input wire [`SL_RANK_W-1:0] m_col_rank,
    input wire [`SL_BG_W-1:0] m_col_bg,
    input wire [`SL_BA_W-1:0] m_col_ba,
    input wire [`SL_COL_W-1:0] m_col_col,
    input wire [`SL_TAG_W-1:0] m_col_tag,
    input wire [`SL_FOLD_W-1:0] m_col_fold,
    input wire m_wdata_valid,
    input wire m_wdata_half,
    input wire [`SL_HALF_W-1:0] m_wdata,
    input wire [`SL_FOLD_W-1:0] m_wdata_fold,
    input wire m_wdata_poison,
    input wire m_rtn_valid,
    input wire [`SL_PORT_W-1:0] m_rtn_port,
    input wire [`SL_RTN_SLOT_W-1:0] m_rtn_slot,
    input wire [`SL_LINE_W-1:0] m_rtn_data,
    input wire [`SL_AXI_RESP_W-1:0] m_rtn_resp,
    input wire m_err_valid,
    input wire [`SL_ECC_RES_W-1:0] m_err_type,
    input wire [`SL_PORT_W-1:0] m_err_port,
    input wire m_err_retry,
    input wire m_err_final,
    input wire [`SL_FOLD_W-1:0] m_err_fold,
    input wire [`SL_ERR_SYND_W-1:0] m_err_synd,
    input wire m_scrub_done,
    input wire m_swb_drop,
    input wire s_ref_done,
    input wire s_rfm_done,
    input wire s_vr_done,
    input wire [`SL_NUM_BANKS-1:0] m_vr_prefer,
    input wire m_ppr_quiet,
    input wire m_ppr_cmd_done,
    input wire idle,
    input wire [`SL_NUM_RANKS-1:0] m_ref_hold
);

  integer file = 0;
  string  prefix;
  string  path;

  // One file per instance, named after its path
  initial begin
    if ($value$plusargs("DUMP_SCHED_IO=%s", prefix)) begin
      path = $sformatf("%m");
      for (int i = 0; i < path.len(); i++) if (path[i] == ".") path[i] = "_";
      file = $fopen({prefix, path, ".txt"}, "w");
    end
  end

  // Inputs and outputs as they stand between the clock edges
  always @(negedge clk) begin
    if (file != 0) $fdisplay(file, "%h %h", `SL_SCHED_IO_IN, `SL_SCHED_IO_OUT);
  end

endmodule
