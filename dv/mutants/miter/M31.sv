// Miter of sl_rh and its copy with mutant M31 (reset value of the registered all-bank flag)

`include "sl_defs.vh"

module sl_rh_miter (
    input wire                        clk,
    input wire                        rst_in,
    input wire                        ctrl_enable,
    input wire                        s_row_valid,
    input wire [   `SL_DFI_CMD_W-1:0] s_row_cmd,
    input wire [      `SL_RANK_W-1:0] s_row_rank,
    input wire [        `SL_BG_W-1:0] s_row_bg,
    input wire [        `SL_BA_W-1:0] s_row_ba,
    input wire [       `SL_ROW_W-1:0] s_row_row,
    input wire                        s_row_ab,
    input wire                        m_rfm_done,
    input wire                        m_vr_done,
    input wire [      `SL_NUM_SB-1:0] ref_soon,
    input wire [2*`SL_APB_DATA_W-1:0] cfg_rh,
    input wire [  `SL_APB_DATA_W-1:0] cfg_tim6,
    input wire [  `SL_APB_DATA_W-1:0] cfg_map_cfg,
    input wire [  `SL_NUM_BANKS-1:0] vr_prefer,
    input wire [      `SL_BANK_W-1:0] cnt_idx
);

  localparam NB = `SL_NUM_BANKS;
  localparam RW = `SL_ROW_W;

  // Reset in the first cycle, then whenever the environment asks
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire rst_n = started_reg & rst_in;

  wire gold_m_rfm_valid;
  wire [`SL_RANK_W-1:0] gold_m_rfm_rank;
  wire [`SL_BA_W-1:0] gold_m_rfm_ba;
  wire gold_m_rfm_force;
  wire gold_m_vr_valid;
  wire [`SL_BANK_W-1:0] gold_m_vr_bank;
  wire [`SL_ROW_W-1:0] gold_m_vr_row;
  wire [`SL_NUM_BANKS-1:0] gold_rh_act_hold;
  wire [`SL_NUM_BANKS-1:0] gold_rh_agg_valid;
  wire [`SL_NUM_BANKS*`SL_ROW_W-1:0] gold_rh_agg_row;
  wire gold_mit_charge;
  wire [`SL_NUM_SB-1:0] gold_rfm_pend;
  wire [`SL_CNT_W-1:0] gold_cnt_mit;

  wire mutant_m_rfm_valid;
  wire [`SL_RANK_W-1:0] mutant_m_rfm_rank;
  wire [`SL_BA_W-1:0] mutant_m_rfm_ba;
  wire mutant_m_rfm_force;
  wire mutant_m_vr_valid;
  wire [`SL_BANK_W-1:0] mutant_m_vr_bank;
  wire [`SL_ROW_W-1:0] mutant_m_vr_row;
  wire [`SL_NUM_BANKS-1:0] mutant_rh_act_hold;
  wire [`SL_NUM_BANKS-1:0] mutant_rh_agg_valid;
  wire [`SL_NUM_BANKS*`SL_ROW_W-1:0] mutant_rh_agg_row;
  wire mutant_mit_charge;
  wire [`SL_NUM_SB-1:0] mutant_rfm_pend;
  wire [`SL_CNT_W-1:0] mutant_cnt_mit;

  sl_rh gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl_enable (ctrl_enable),
      .s_row_valid (s_row_valid),
      .s_row_cmd   (s_row_cmd),
      .s_row_rank  (s_row_rank),
      .s_row_bg    (s_row_bg),
      .s_row_ba    (s_row_ba),
      .s_row_row   (s_row_row),
      .s_row_ab    (s_row_ab),
      .m_rfm_done  (m_rfm_done),
      .m_vr_done   (m_vr_done),
      .ref_soon    (ref_soon),
      .cfg_rh      (cfg_rh),
      .cfg_tim6    (cfg_tim6),
      .cfg_map_cfg (cfg_map_cfg),
      .cnt_idx     (cnt_idx),
      .m_rfm_valid (gold_m_rfm_valid),
      .m_rfm_rank  (gold_m_rfm_rank),
      .m_rfm_ba    (gold_m_rfm_ba),
      .m_rfm_force (gold_m_rfm_force),
      .m_vr_valid  (gold_m_vr_valid),
      .m_vr_bank   (gold_m_vr_bank),
      .m_vr_row    (gold_m_vr_row),
      .rh_act_hold (gold_rh_act_hold),
      .rh_agg_valid(gold_rh_agg_valid),
      .rh_agg_row  (gold_rh_agg_row),
      .vr_prefer   (vr_prefer),
      .mit_charge  (gold_mit_charge),
      .rfm_pend    (gold_rfm_pend),
      .cnt_mit     (gold_cnt_mit)
  );

  sl_rh_mutant mutant (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl_enable (ctrl_enable),
      .s_row_valid (s_row_valid),
      .s_row_cmd   (s_row_cmd),
      .s_row_rank  (s_row_rank),
      .s_row_bg    (s_row_bg),
      .s_row_ba    (s_row_ba),
      .s_row_row   (s_row_row),
      .s_row_ab    (s_row_ab),
      .m_rfm_done  (m_rfm_done),
      .m_vr_done   (m_vr_done),
      .ref_soon    (ref_soon),
      .cfg_rh      (cfg_rh),
      .cfg_tim6    (cfg_tim6),
      .cfg_map_cfg (cfg_map_cfg),
      .cnt_idx     (cnt_idx),
      .m_rfm_valid (mutant_m_rfm_valid),
      .m_rfm_rank  (mutant_m_rfm_rank),
      .m_rfm_ba    (mutant_m_rfm_ba),
      .m_rfm_force (mutant_m_rfm_force),
      .m_vr_valid  (mutant_m_vr_valid),
      .m_vr_bank   (mutant_m_vr_bank),
      .m_vr_row    (mutant_m_vr_row),
      .rh_act_hold (mutant_rh_act_hold),
      .rh_agg_valid(mutant_rh_agg_valid),
      .rh_agg_row  (mutant_rh_agg_row),
      .vr_prefer   (vr_prefer),
      .mit_charge  (mutant_mit_charge),
      .rfm_pend    (mutant_rfm_pend),
      .cnt_mit     (mutant_cnt_mit)
  );

  // State of the two copies: equal, except the mutated flag while its command is not valid
  reg state_equal;

  always @(*) begin : p_state
    integer index;
    state_equal = (
      gold.cnt_mit_reg == mutant.cnt_mit_reg &&
      gold.e_bank_reg == mutant.e_bank_reg &&
      gold.e_cmd_reg == mutant.e_cmd_reg &&
      gold.e_en_reg == mutant.e_en_reg &&
      gold.e_row_reg == mutant.e_row_reg &&
      gold.e_valid_reg == mutant.e_valid_reg &&
      gold.mit_charge_reg == mutant.mit_charge_reg &&
      gold.mit_hot_reg == mutant.mit_hot_reg &&
      gold.rfm_hot_reg == mutant.rfm_hot_reg &&
      gold.row_top_reg == mutant.row_top_reg &&
      gold.u_mg.a_bank_reg == mutant.u_mg.a_bank_reg &&
      gold.u_mg.a_behind_fin_reg == mutant.u_mg.a_behind_fin_reg &&
      gold.u_mg.a_en_reg == mutant.u_mg.a_en_reg &&
      gold.u_mg.a_epoch_reg == mutant.u_mg.a_epoch_reg &&
      gold.u_mg.a_fin_reg == mutant.u_mg.a_fin_reg &&
      gold.u_mg.a_from_c_reg == mutant.u_mg.a_from_c_reg &&
      gold.u_mg.a_from_d_reg == mutant.u_mg.a_from_d_reg &&
      gold.u_mg.a_row_reg == mutant.u_mg.a_row_reg &&
      gold.u_mg.a_source_ok_reg == mutant.u_mg.a_source_ok_reg &&
      gold.u_mg.a_valid_reg == mutant.u_mg.a_valid_reg &&
      gold.u_mg.b_bank_reg == mutant.u_mg.b_bank_reg &&
      gold.u_mg.b_busy_reg == mutant.u_mg.b_busy_reg &&
      gold.u_mg.b_en_reg == mutant.u_mg.b_en_reg &&
      gold.u_mg.b_epoch_reg == mutant.u_mg.b_epoch_reg &&
      gold.u_mg.b_fin_reg == mutant.u_mg.b_fin_reg &&
      gold.u_mg.b_free_first_reg == mutant.u_mg.b_free_first_reg &&
      gold.u_mg.b_ge_dec_reg == mutant.u_mg.b_ge_dec_reg &&
      gold.u_mg.b_ge_inc_reg == mutant.u_mg.b_ge_inc_reg &&
      gold.u_mg.b_ge_now_reg == mutant.u_mg.b_ge_now_reg &&
      gold.u_mg.b_hit_any_reg == mutant.u_mg.b_hit_any_reg &&
      gold.u_mg.b_hit_reg == mutant.u_mg.b_hit_reg &&
      gold.u_mg.b_row_reg == mutant.u_mg.b_row_reg &&
      gold.u_mg.b_valid_reg == mutant.u_mg.b_valid_reg &&
      gold.u_mg.b_word_reg == mutant.u_mg.b_word_reg &&
      gold.u_mg.b_zero_any_reg == mutant.u_mg.b_zero_any_reg &&
      gold.u_mg.busy_reg == mutant.u_mg.busy_reg &&
      gold.u_mg.c_bank_reg == mutant.u_mg.c_bank_reg &&
      gold.u_mg.c_epoch_reg == mutant.u_mg.c_epoch_reg &&
      gold.u_mg.c_valid_reg == mutant.u_mg.c_valid_reg &&
      gold.u_mg.c_word_reg == mutant.u_mg.c_word_reg &&
      gold.u_mg.d_word_reg == mutant.u_mg.d_word_reg &&
      gold.u_mg.epoch_reg == mutant.u_mg.epoch_reg &&
      gold.u_mg.fin_bank_reg == mutant.u_mg.fin_bank_reg &&
      gold.u_mg.fin_en_reg == mutant.u_mg.fin_en_reg &&
      gold.u_mg.fin_pend_reg == mutant.u_mg.fin_pend_reg &&
      gold.u_mg.refi_count_reg == mutant.u_mg.refi_count_reg &&
      gold.u_mg.stale_reg == mutant.u_mg.stale_reg &&
      gold.u_mg.thresh_less_reg == mutant.u_mg.thresh_less_reg &&
      gold.u_mg.thresh_more_reg == mutant.u_mg.thresh_more_reg &&
      gold.u_mg.thresh_on_reg == mutant.u_mg.thresh_on_reg &&
      gold.u_mg.thresh_one_reg == mutant.u_mg.thresh_one_reg &&
      gold.u_mg.thresh_reg == mutant.u_mg.thresh_reg &&
      gold.u_mg.u_table.rd_data_reg == mutant.u_mg.u_table.rd_data_reg &&
      gold.u_mg.window_count_reg == mutant.u_mg.window_count_reg &&
      gold.u_raa.count_reg == mutant.u_raa.count_reg &&
      gold.u_raa.en_reg == mutant.u_raa.en_reg &&
      gold.u_raa.force_reg == mutant.u_raa.force_reg &&
      gold.u_raa.hold_reg == mutant.u_raa.hold_reg &&
      gold.u_raa.imt_on_reg == mutant.u_raa.imt_on_reg &&
      gold.u_raa.imt_reg == mutant.u_raa.imt_reg &&
      gold.u_raa.lower_reg == mutant.u_raa.lower_reg &&
      gold.u_raa.m_rfm_ba == mutant.u_raa.m_rfm_ba &&
      gold.u_raa.m_rfm_force == mutant.u_raa.m_rfm_force &&
      gold.u_raa.m_rfm_rank == mutant.u_raa.m_rfm_rank &&
      gold.u_raa.m_rfm_valid == mutant.u_raa.m_rfm_valid &&
      gold.u_raa.mmt_on_reg == mutant.u_raa.mmt_on_reg &&
      gold.u_raa.mmt_reg == mutant.u_raa.mmt_reg &&
      gold.u_raa.need_reg == mutant.u_raa.need_reg &&
      gold.u_vr.agg_row_reg == mutant.u_vr.agg_row_reg &&
      gold.u_vr.agg_valid_reg == mutant.u_vr.agg_valid_reg &&
      gold.u_vr.done_hot_reg == mutant.u_vr.done_hot_reg &&
      gold.u_vr.load_hot_reg == mutant.u_vr.load_hot_reg &&
      gold.u_vr.high_ok_reg == mutant.u_vr.high_ok_reg &&
      gold.u_vr.high_row_reg == mutant.u_vr.high_row_reg &&
      gold.u_vr.m_vr_bank == mutant.u_vr.m_vr_bank &&
      gold.u_vr.m_vr_row == mutant.u_vr.m_vr_row &&
      gold.u_vr.m_vr_valid == mutant.u_vr.m_vr_valid &&
      gold.u_vr.state_reg == mutant.u_vr.state_reg &&
      (gold.e_ab_reg == mutant.e_ab_reg || !gold.e_valid_reg));
    for (index = 0; index < NB; index = index + 1) begin
      if (gold.u_mg.u_table.mem[index] != mutant.u_mg.u_table.mem[index]) state_equal = 1'b0;
      if (gold.mit_count_reg[index] != mutant.mit_count_reg[index]) state_equal = 1'b0;
    end
  end

  // Both copies start from the same power-up state
  always @(*) begin
    if (!started_reg) assume (state_equal);
  end

  a_state :
  assert property (@(posedge clk) state_equal);

  // Outputs, qualified by their valid bits
  reg agg_rows_equal;

  always @(*) begin : p_agg
    integer bank;
    agg_rows_equal = 1'b1;
    for (bank = 0; bank < NB; bank = bank + 1) begin
      if (gold_rh_agg_valid[bank] && gold_rh_agg_row[bank*RW+:RW] != mutant_rh_agg_row[bank*RW+:RW])
        agg_rows_equal = 1'b0;
    end
  end

  a_rfm :
  assert property (@(posedge clk) !started_reg || (gold_m_rfm_valid == mutant_m_rfm_valid &&
      (!gold_m_rfm_valid || {gold_m_rfm_rank, gold_m_rfm_ba, gold_m_rfm_force} ==
                            {mutant_m_rfm_rank, mutant_m_rfm_ba, mutant_m_rfm_force})));
  a_vr :
  assert property (@(posedge clk) !started_reg || (gold_m_vr_valid == mutant_m_vr_valid &&
      (!gold_m_vr_valid || {gold_m_vr_bank, gold_m_vr_row} == {mutant_m_vr_bank, mutant_m_vr_row})));
  a_holds :
  assert property (@(posedge clk) !started_reg || (gold_rh_act_hold == mutant_rh_act_hold &&
      gold_rh_agg_valid == mutant_rh_agg_valid && agg_rows_equal));
  a_counters :
  assert property (@(posedge clk) !started_reg || (gold_mit_charge == mutant_mit_charge &&
      gold_rfm_pend == mutant_rfm_pend && gold_cnt_mit == mutant_cnt_mit));

endmodule
