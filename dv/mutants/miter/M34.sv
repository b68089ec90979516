// Miter of sl_repair_track and its copy with mutant M34 (reset value of the stage-2 CE flag)

`include "sl_defs.vh"

module sl_repair_track_miter (
    input wire                          clk,
    input wire                          rst_in,
    input wire                          s_event_valid,
    input wire [     `SL_ECC_RES_W-1:0] s_event_type,
    input wire                          s_event_sc,
    input wire                          s_event_final,
    input wire [        `SL_FOLD_W-1:0] s_event_fold,
    input wire [     `SL_REP_DEV_W-1:0] s_event_dev,
    input wire                          cfg_ppr_en,
    input wire                          cfg_spare_en,
    input wire [    `SL_APB_DATA_W-1:0] cfg_thresh,
    input wire [    `SL_APB_DATA_W-1:0] ppr_res,
    input wire                          fifo_room,
    input wire                          clear_row,
    input wire [     `SL_REP_LOC_W-1:0] clear_loc,
    input wire                          clear_bank,
    input wire [`SL_REP_BANK_IDX_W-1:0] clear_bank_idx,
    input wire [ `SL_REP_TAB_IDX_W-1:0] tab_idx
);

  localparam N = `SL_REP_ROWS;
  localparam NB = `SL_REP_BANKS;
  localparam NSLOT = 32;
  localparam LW = `SL_REP_LOC_W;
  localparam DW = `SL_APB_DATA_W;

  // Reset in the first cycle, then whenever the environment asks
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire rst_n = started_reg & rst_in;

  wire gold_auto_valid;
  wire gold_auto_kind;
  wire [LW-1:0] gold_auto_loc;
  wire gold_auto_drop;
  wire gold_ev_row;
  wire gold_ev_bank;
  wire gold_ev_dev;
  wire [DW-1:0] gold_cand_row;
  wire [DW-1:0] gold_cand_bank;
  wire [DW-1:0] gold_dev_fail;
  wire [DW-1:0] gold_tab_data;

  wire mutant_auto_valid;
  wire mutant_auto_kind;
  wire [LW-1:0] mutant_auto_loc;
  wire mutant_auto_drop;
  wire mutant_ev_row;
  wire mutant_ev_bank;
  wire mutant_ev_dev;
  wire [DW-1:0] mutant_cand_row;
  wire [DW-1:0] mutant_cand_bank;
  wire [DW-1:0] mutant_dev_fail;
  wire [DW-1:0] mutant_tab_data;

  sl_repair_track gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_event_valid (s_event_valid),
      .s_event_type  (s_event_type),
      .s_event_sc    (s_event_sc),
      .s_event_final (s_event_final),
      .s_event_fold  (s_event_fold),
      .s_event_dev   (s_event_dev),
      .cfg_ppr_en    (cfg_ppr_en),
      .cfg_spare_en  (cfg_spare_en),
      .cfg_thresh    (cfg_thresh),
      .ppr_res       (ppr_res),
      .fifo_room     (fifo_room),
      .auto_valid    (gold_auto_valid),
      .auto_kind     (gold_auto_kind),
      .auto_loc      (gold_auto_loc),
      .auto_drop     (gold_auto_drop),
      .clear_row     (clear_row),
      .clear_loc     (clear_loc),
      .clear_bank    (clear_bank),
      .clear_bank_idx(clear_bank_idx),
      .ev_row        (gold_ev_row),
      .ev_bank       (gold_ev_bank),
      .ev_dev        (gold_ev_dev),
      .cand_row      (gold_cand_row),
      .cand_bank     (gold_cand_bank),
      .dev_fail      (gold_dev_fail),
      .tab_idx       (tab_idx),
      .tab_data      (gold_tab_data)
  );

  sl_repair_track_mutant mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_event_valid (s_event_valid),
      .s_event_type  (s_event_type),
      .s_event_sc    (s_event_sc),
      .s_event_final (s_event_final),
      .s_event_fold  (s_event_fold),
      .s_event_dev   (s_event_dev),
      .cfg_ppr_en    (cfg_ppr_en),
      .cfg_spare_en  (cfg_spare_en),
      .cfg_thresh    (cfg_thresh),
      .ppr_res       (ppr_res),
      .fifo_room     (fifo_room),
      .auto_valid    (mutant_auto_valid),
      .auto_kind     (mutant_auto_kind),
      .auto_loc      (mutant_auto_loc),
      .auto_drop     (mutant_auto_drop),
      .clear_row     (clear_row),
      .clear_loc     (clear_loc),
      .clear_bank    (clear_bank),
      .clear_bank_idx(clear_bank_idx),
      .ev_row        (mutant_ev_row),
      .ev_bank       (mutant_ev_bank),
      .ev_dev        (mutant_ev_dev),
      .cand_row      (mutant_cand_row),
      .cand_bank     (mutant_cand_bank),
      .dev_fail      (mutant_dev_fail),
      .tab_idx       (tab_idx),
      .tab_data      (mutant_tab_data)
  );

  // State of the two copies: equal, except the mutated flag while stage 2 is not valid
  reg state_equal;

  always @(*) begin : p_state
    integer index;
    state_equal = (
      gold.s1_valid_reg == mutant.s1_valid_reg &&
      gold.s1_ce_reg == mutant.s1_ce_reg &&
      gold.s1_loc_reg == mutant.s1_loc_reg &&
      gold.s1_dev_reg == mutant.s1_dev_reg &&
      gold.s2_valid_reg == mutant.s2_valid_reg &&
      gold.s2_ok_reg == mutant.s2_ok_reg &&
      gold.s2_idx_reg == mutant.s2_idx_reg &&
      gold.s2_loc_reg == mutant.s2_loc_reg &&
      gold.s2_dev_reg == mutant.s2_dev_reg &&
      gold.s2_count_reg == mutant.s2_count_reg &&
      gold.s2_ue_reg == mutant.s2_ue_reg &&
      gold.s2_cand_reg == mutant.s2_cand_reg &&
      gold.s2_dev_valid_reg == mutant.s2_dev_valid_reg &&
      gold.s2_entry_dev_reg == mutant.s2_entry_dev_reg &&
      gold.s2_bank_cnt_reg == mutant.s2_bank_cnt_reg &&
      gold.s2_bank_cand_reg == mutant.s2_bank_cand_reg &&
      gold.valid_reg == mutant.valid_reg &&
      gold.dev_valid_reg == mutant.dev_valid_reg &&
      gold.ue_reg == mutant.ue_reg &&
      gold.cand_reg == mutant.cand_reg &&
      gold.bank_cand_reg == mutant.bank_cand_reg &&
      gold.dev_failed_reg == mutant.dev_failed_reg &&
      gold.ev_dev == mutant.ev_dev &&
      gold.ev_row == mutant.ev_row &&
      gold.ev_bank == mutant.ev_bank &&
      gold.cand_row == mutant.cand_row &&
      gold.cand_bank == mutant.cand_bank &&
      gold.tab_data == mutant.tab_data &&
      (gold.s2_ce_reg == mutant.s2_ce_reg || !gold.s2_valid_reg));
    for (index = 0; index < N; index = index + 1) begin
      if (gold.loc_reg[index] != mutant.loc_reg[index]) state_equal = 1'b0;
      if (gold.count_reg[index] != mutant.count_reg[index]) state_equal = 1'b0;
      if (gold.dev_reg[index] != mutant.dev_reg[index]) state_equal = 1'b0;
    end
    for (index = 0; index < NB; index = index + 1) begin
      if (gold.bank_cnt_reg[index] != mutant.bank_cnt_reg[index]) state_equal = 1'b0;
    end
    for (index = 0; index < NSLOT; index = index + 1) begin
      if (gold.dev_map_reg[index] != mutant.dev_map_reg[index]) state_equal = 1'b0;
      if (gold.dev_cnt_reg[index] != mutant.dev_cnt_reg[index]) state_equal = 1'b0;
    end
  end

  // Both copies start from the same power-up state
  always @(*) begin
    if (!started_reg) assume (state_equal);
  end

  a_state :
  assert property (@(posedge clk) state_equal);

  // Outputs, the request qualified by its valid bit
  a_auto :
  assert property (@(posedge clk) !started_reg || (gold_auto_valid == mutant_auto_valid &&
      gold_auto_drop == mutant_auto_drop && (!gold_auto_valid ||
      {gold_auto_kind, gold_auto_loc} == {mutant_auto_kind, mutant_auto_loc})));
  a_events :
  assert property (@(posedge clk) !started_reg || (gold_ev_row == mutant_ev_row &&
      gold_ev_bank == mutant_ev_bank && gold_ev_dev == mutant_ev_dev));
  a_records :
  assert property (@(posedge clk) !started_reg || (gold_cand_row == mutant_cand_row &&
      gold_cand_bank == mutant_cand_bank && gold_dev_fail == mutant_dev_fail &&
      gold_tab_data == mutant_tab_data));

endmodule
