// Miter of sl_ref and its copy with mutant M29 (reset value of the request rank)

`include "sl_defs.vh"

module sl_ref_miter (
    input wire                      clk,
    input wire                      rst_in,
    input wire                      ctrl_enable,
    input wire                      ctrl_sr_req,
    input wire                      frame_sync,
    input wire                      m_ref_done,
    input wire [    `SL_NUM_SB-1:0] rfm_pend,
    input wire [ `SL_NUM_RANKS-1:0] quiesce_hold,
    input wire [ `SL_NUM_RANKS-1:0] ref_hold,
    input wire [`SL_APB_DATA_W-1:0] cfg_ref_cfg,
    input wire [`SL_APB_DATA_W-1:0] cfg_ref_window,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim4,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim5,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim6,
    input wire [`SL_APB_DATA_W-1:0] cfg_map_cfg
);

  // Reset in the first cycle, then whenever the environment asks
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire                                    rst_n = started_reg & rst_in;

  wire                                    gold_valid;
  wire [               `SL_DFI_CMD_W-1:0] gold_cmd;
  wire                                    gold_ab;
  wire [                  `SL_RANK_W-1:0] gold_rank;
  wire [                    `SL_BA_W-1:0] gold_ba;
  wire                                    gold_force;
  wire [                  `SL_NUM_SB-1:0] gold_soon;
  wire                                    gold_sr_active;
  wire [`SL_NUM_RANKS*`SL_REF_ROOM_W-1:0] gold_room;
  wire [              `SL_REF_LEFT_W-1:0] gold_win_left;

  wire                                    mutant_valid;
  wire [               `SL_DFI_CMD_W-1:0] mutant_cmd;
  wire                                    mutant_ab;
  wire [                  `SL_RANK_W-1:0] mutant_rank;
  wire [                    `SL_BA_W-1:0] mutant_ba;
  wire                                    mutant_force;
  wire [                  `SL_NUM_SB-1:0] mutant_soon;
  wire                                    mutant_sr_active;
  wire [`SL_NUM_RANKS*`SL_REF_ROOM_W-1:0] mutant_room;
  wire [              `SL_REF_LEFT_W-1:0] mutant_win_left;

  sl_ref gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_enable   (ctrl_enable),
      .ctrl_sr_req   (ctrl_sr_req),
      .frame_sync    (frame_sync),
      .m_ref_valid   (gold_valid),
      .m_ref_cmd     (gold_cmd),
      .m_ref_ab      (gold_ab),
      .m_ref_rank    (gold_rank),
      .m_ref_ba      (gold_ba),
      .m_ref_force   (gold_force),
      .m_ref_done    (m_ref_done),
      .rfm_pend      (rfm_pend),
      .ref_soon      (gold_soon),
      .quiesce_hold  (quiesce_hold),
      .ref_hold      (ref_hold),
      .m_ref_room    (gold_room),
      .m_win_left    (gold_win_left),
      .cfg_ref_cfg   (cfg_ref_cfg),
      .cfg_ref_window(cfg_ref_window),
      .cfg_tim4      (cfg_tim4),
      .cfg_tim5      (cfg_tim5),
      .cfg_tim6      (cfg_tim6),
      .cfg_map_cfg   (cfg_map_cfg),
      .sr_active     (gold_sr_active)
  );

  sl_ref_mutant mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_enable   (ctrl_enable),
      .ctrl_sr_req   (ctrl_sr_req),
      .frame_sync    (frame_sync),
      .m_ref_valid   (mutant_valid),
      .m_ref_cmd     (mutant_cmd),
      .m_ref_ab      (mutant_ab),
      .m_ref_rank    (mutant_rank),
      .m_ref_ba      (mutant_ba),
      .m_ref_force   (mutant_force),
      .m_ref_done    (m_ref_done),
      .rfm_pend      (rfm_pend),
      .ref_soon      (mutant_soon),
      .quiesce_hold  (quiesce_hold),
      .ref_hold      (ref_hold),
      .m_ref_room    (mutant_room),
      .m_win_left    (mutant_win_left),
      .cfg_ref_cfg   (cfg_ref_cfg),
      .cfg_ref_window(cfg_ref_window),
      .cfg_tim4      (cfg_tim4),
      .cfg_tim5      (cfg_tim5),
      .cfg_tim6      (cfg_tim6),
      .cfg_map_cfg   (cfg_map_cfg),
      .sr_active     (mutant_sr_active)
  );

  // The scheduler answers only a request offered in the cycle before
  reg valid_prev_reg = 1'b0;

  always @(posedge clk) valid_prev_reg <= rst_n & gold_valid;

  always @(*) assume (!m_ref_done || valid_prev_reg);

  // Outputs, qualified by their valid bits, from the first cycle after reset
  a_valid :
  assert property (@(posedge clk) !started_reg || gold_valid == mutant_valid);
  a_fields :
  assert property (@(posedge clk) !started_reg || !gold_valid ||
      {gold_cmd, gold_ab, gold_rank, gold_ba, gold_force} ==
      {mutant_cmd, mutant_ab, mutant_rank, mutant_ba, mutant_force});
  a_soon :
  assert property (@(posedge clk) !started_reg || gold_soon == mutant_soon);
  a_sr_active :
  assert property (@(posedge clk) !started_reg || gold_sr_active == mutant_sr_active);
  a_room :
  assert property (@(posedge clk) !started_reg ||
      {gold_room, gold_win_left} == {mutant_room, mutant_win_left});

  // Induction lemmas: every other register is equal, and the mutated one
  // differs only while no request is offered or answered
  a_rank_idle :
  assert property (@(posedge clk) !started_reg || gold.req_rank_reg == mutant.req_rank_reg ||
      (!gold.req_valid_reg && !valid_prev_reg));
  a_request :
  assert property (@(posedge clk) !started_reg ||
      {gold.req_valid_reg, gold.req_cmd_reg, gold.req_ab_reg, gold.req_ba_reg,
       gold.req_force_reg, gold.req_rfm_reg, gold.last_rank_reg} ==
      {mutant.req_valid_reg, mutant.req_cmd_reg, mutant.req_ab_reg, mutant.req_ba_reg,
       mutant.req_force_reg, mutant.req_rfm_reg, mutant.last_rank_reg});
  a_thresholds :
  assert property (@(posedge clk) !started_reg ||
      {gold.cap_reg, gold.cap_less1_reg, gold.floor_reg, gold.refi_last_reg,
       gold.soon_from_reg, gold.fit_from_reg, gold.len_fits_reg} ==
      {mutant.cap_reg, mutant.cap_less1_reg, mutant.floor_reg, mutant.refi_last_reg,
       mutant.soon_from_reg, mutant.fit_from_reg, mutant.len_fits_reg});
  a_window :
  assert property (@(posedge clk) !started_reg ||
      {gold.frame_prev_reg, gold.window_left_reg, gold.fit_reg, gold.ref_soon_reg,
       gold.sr_active_reg} ==
      {mutant.frame_prev_reg, mutant.window_left_reg, mutant.fit_reg, mutant.ref_soon_reg,
       mutant.sr_active_reg});
  a_rank0 :
  assert property (@(posedge clk) !started_reg ||
      {gold.debit_reg[0], gold.interval_reg[0], gold.round_reg[0], gold.sr_state_reg[0],
       gold.exit_wait_reg[0], gold.rfc_wait_reg[0]} ==
      {mutant.debit_reg[0], mutant.interval_reg[0], mutant.round_reg[0],
       mutant.sr_state_reg[0], mutant.exit_wait_reg[0], mutant.rfc_wait_reg[0]});
  a_rank1 :
  assert property (@(posedge clk) !started_reg ||
      {gold.debit_reg[1], gold.interval_reg[1], gold.round_reg[1], gold.sr_state_reg[1],
       gold.exit_wait_reg[1], gold.rfc_wait_reg[1]} ==
      {mutant.debit_reg[1], mutant.interval_reg[1], mutant.round_reg[1],
       mutant.sr_state_reg[1], mutant.exit_wait_reg[1], mutant.rfc_wait_reg[1]});
  a_room_stages :
  assert property (@(posedge clk) !started_reg ||
      {gold.room_intervals_reg[0], gold.room_intervals_reg[1], gold.room_elapsed_reg[0],
       gold.room_elapsed_reg[1], gold.room_full_reg[0], gold.room_full_reg[1],
       gold.room_lag_reg[0], gold.room_lag_reg[1], gold.room_reg[0], gold.room_reg[1],
       gold.refi_unit_reg} ==
      {mutant.room_intervals_reg[0], mutant.room_intervals_reg[1], mutant.room_elapsed_reg[0],
       mutant.room_elapsed_reg[1], mutant.room_full_reg[0], mutant.room_full_reg[1],
       mutant.room_lag_reg[0], mutant.room_lag_reg[1], mutant.room_reg[0], mutant.room_reg[1],
       mutant.refi_unit_reg});

endmodule
