// Formal wrapper of sl_bank: commands to one symbolic bank against a shadow of every spacing

`include "sl_defs.vh"

module sl_bank_fv (
    input wire                     clk,
    input wire                     s_row_valid,
    input wire [`SL_DFI_CMD_W-1:0] s_row_cmd,
    input wire [   `SL_RANK_W-1:0] s_row_rank,
    input wire [     `SL_BG_W-1:0] s_row_bg,
    input wire [     `SL_BA_W-1:0] s_row_ba,
    input wire                     s_row_ab,
    input wire                     s_col_valid,
    input wire [`SL_DFI_CMD_W-1:0] s_col_cmd,
    input wire [   `SL_RANK_W-1:0] s_col_rank,
    input wire [     `SL_BG_W-1:0] s_col_bg,
    input wire [     `SL_BA_W-1:0] s_col_ba,
    input wire [   `SL_BANK_W-1:0] cnt_idx
);

  localparam AGE_W = 6;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  // Timing set and target bank: symbolic, constant
  reg [`SL_APB_DATA_W-1:0] tim0_reg;
  reg [`SL_APB_DATA_W-1:0] tim1_reg;
  reg [`SL_APB_DATA_W-1:0] tim2_reg;
  reg [`SL_APB_DATA_W-1:0] tim3_reg;
  reg [`SL_APB_DATA_W-1:0] tim4_reg;
  reg [`SL_APB_DATA_W-1:0] tim5_reg;
  reg [    `SL_RANK_W-1:0] t_rank_reg;
  reg [      `SL_BG_W-1:0] t_bg_reg;
  reg [      `SL_BA_W-1:0] t_ba_reg;

  always @(posedge clk) begin
    tim0_reg   <= tim0_reg;
    tim1_reg   <= tim1_reg;
    tim2_reg   <= tim2_reg;
    tim3_reg   <= tim3_reg;
    tim4_reg   <= tim4_reg;
    tim5_reg   <= tim5_reg;
    t_rank_reg <= t_rank_reg;
    t_bg_reg   <= t_bg_reg;
    t_ba_reg   <= t_ba_reg;
  end

  // Every value fits the counter widths of this build
  function fits;
    input [`SL_APB_DATA_W-1:0] word;
    integer field;
    begin
      fits = 1'b1;
      for (field = 0; field < 4; field = field + 1) begin
        if (word[8*field+:8] >= (1 << `SL_T_W)) fits = 1'b0;
      end
    end
  endfunction

  always @(*) begin
    assume (fits(tim0_reg) && fits(tim1_reg) && fits(tim2_reg) && fits(tim3_reg) && fits(tim4_reg));
    assume (tim5_reg[15:0] < (1 << `SL_T_LONG_W) && tim5_reg[31:16] < (1 << `SL_T_LONG_W));
  end

  wire [AGE_W-1:0] t_rcd = tim0_reg[`SL_TIM0_RCD];
  wire [AGE_W-1:0] t_rp = tim0_reg[`SL_TIM0_RP];
  wire [AGE_W-1:0] t_ras = tim0_reg[`SL_TIM0_RAS];
  wire [AGE_W-1:0] t_rc = tim0_reg[`SL_TIM0_RC];
  wire [AGE_W-1:0] t_rrd_s = tim1_reg[`SL_TIM1_RRD_S];
  wire [AGE_W-1:0] t_rrd_l = tim1_reg[`SL_TIM1_RRD_L];
  wire [AGE_W-1:0] t_ccd_s = tim1_reg[`SL_TIM1_CCD_S];
  wire [AGE_W-1:0] t_ccd_l = tim1_reg[`SL_TIM1_CCD_L];
  wire [AGE_W-1:0] t_ccd_l_wr = tim2_reg[`SL_TIM2_CCD_L_WR];
  wire [AGE_W-1:0] t_wtr_s = tim2_reg[`SL_TIM2_WTR_S];
  wire [AGE_W-1:0] t_wtr_l = tim2_reg[`SL_TIM2_WTR_L];
  wire [AGE_W-1:0] t_rtp = tim2_reg[`SL_TIM2_RTP];
  wire [AGE_W-1:0] t_wr = tim3_reg[`SL_TIM3_WR];
  wire [AGE_W-1:0] t_faw = tim3_reg[`SL_TIM3_FAW];
  wire [AGE_W-1:0] t_rfcsb = tim4_reg[`SL_TIM4_RFCSB];
  wire [AGE_W-1:0] t_rfmsb = tim4_reg[`SL_TIM4_RFMSB];
  wire [AGE_W-1:0] t_rfc1 = tim5_reg[`SL_TIM5_RFC1];
  wire [AGE_W-1:0] t_xs = tim5_reg[`SL_TIM5_XS];

  // Reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire                     rst_n = started_reg;

  wire [`SL_NUM_BANKS-1:0] bank_act_ok;
  wire [`SL_NUM_BANKS-1:0] bank_rd_ok;
  wire [`SL_NUM_BANKS-1:0] bank_wr_ok;
  wire [`SL_NUM_BANKS-1:0] bank_pre_ok;
  wire [   `SL_NUM_SB-1:0] group_ref_ok;
  wire [`SL_NUM_RANKS-1:0] rank_ref_ok;
  wire [    `SL_CNT_W-1:0] cnt_act;

  sl_bank dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_row_valid (s_row_valid),
      .s_row_cmd   (s_row_cmd),
      .s_row_rank  (s_row_rank),
      .s_row_bg    (s_row_bg),
      .s_row_ba    (s_row_ba),
      .s_row_ab    (s_row_ab),
      .s_col_valid (s_col_valid),
      .s_col_cmd   (s_col_cmd),
      .s_col_rank  (s_col_rank),
      .s_col_bg    (s_col_bg),
      .s_col_ba    (s_col_ba),
      .bank_act_ok (bank_act_ok),
      .bank_rd_ok  (bank_rd_ok),
      .bank_wr_ok  (bank_wr_ok),
      .bank_pre_ok (bank_pre_ok),
      .group_ref_ok(group_ref_ok),
      .rank_ref_ok (rank_ref_ok),
      .cfg_tim0    (tim0_reg),
      .cfg_tim1    (tim1_reg),
      .cfg_tim2    (tim2_reg),
      .cfg_tim3    (tim3_reg),
      .cfg_tim4    (tim4_reg),
      .cfg_tim5    (tim5_reg),
      .cnt_idx     (cnt_idx),
      .cnt_act     (cnt_act)
  );

  // Commands of this cycle, as seen from the target bank
  wire [`SL_BANK_W-1:0] target = {t_rank_reg, t_bg_reg, t_ba_reg};
  wire [`SL_RANK_W+`SL_BA_W-1:0] t_group = {t_rank_reg, t_ba_reg};

  wire row_rank = s_row_valid && (s_row_rank == t_rank_reg);
  wire row_bank = row_rank && (s_row_bg == t_bg_reg) && (s_row_ba == t_ba_reg);
  wire row_group = row_rank && (s_row_ba == t_ba_reg);
  wire col_rank = s_col_valid && (s_col_rank == t_rank_reg);
  wire col_bank = col_rank && (s_col_bg == t_bg_reg) && (s_col_ba == t_ba_reg);

  wire act_rank = row_rank && (s_row_cmd == `SL_CMD_ACT);
  wire act_same_bg = act_rank && (s_row_bg == t_bg_reg);
  wire act_bank = row_bank && (s_row_cmd == `SL_CMD_ACT);
  wire pre_bank = (s_row_cmd == `SL_CMD_PRE) && (row_bank || (row_rank && s_row_ab));
  wire refresh_row = (s_row_cmd == `SL_CMD_REF) || (s_row_cmd == `SL_CMD_RFM);
  wire refab_rank = row_rank && refresh_row && s_row_ab;
  wire refsb_group = row_group && !s_row_ab && (s_row_cmd == `SL_CMD_REF);
  wire rfmsb_group = row_group && !s_row_ab && (s_row_cmd == `SL_CMD_RFM);
  wire refresh_bank = refab_rank || refsb_group || rfmsb_group;
  wire sre_rank = row_rank && (s_row_cmd == `SL_CMD_SRE);
  wire srx_rank = row_rank && (s_row_cmd == `SL_CMD_SRX);
  wire rd_rank = col_rank && (s_col_cmd == `SL_CMD_RD);
  wire wr_rank = col_rank && (s_col_cmd == `SL_CMD_WR);
  wire col_same_bg = (s_col_bg == t_bg_reg);
  wire rd_bank = col_bank && (s_col_cmd == `SL_CMD_RD);
  wire wr_bank = col_bank && (s_col_cmd == `SL_CMD_WR);

  // Cycles since the last command of each kind, 1 for the previous cycle
  reg [AGE_W-1:0] age_act_reg;
  reg [AGE_W-1:0] age_pre_reg;
  reg [AGE_W-1:0] age_rd_reg;
  reg [AGE_W-1:0] age_wr_reg;
  reg [AGE_W-1:0] age_act_l_reg;
  reg [AGE_W-1:0] age_act_s_reg;
  reg [AGE_W-1:0] age_rd_l_reg;
  reg [AGE_W-1:0] age_rd_s_reg;
  reg [AGE_W-1:0] age_wr_l_reg;
  reg [AGE_W-1:0] age_wr_s_reg;
  reg [AGE_W-1:0] age_refab_reg;
  reg [AGE_W-1:0] age_srx_reg;
  reg [AGE_W-1:0] age_refsb_reg;
  reg [AGE_W-1:0] age_rfmsb_reg;
  reg [AGE_W-1:0] age_sre_reg;
  reg [AGE_W-1:0] age_faw_reg[0:4];
  reg sr_reg;
  reg sr_prev_reg;

  function [AGE_W-1:0] older;
    input [AGE_W-1:0] age;
    input hit;
    begin
      if (hit) older = 1;
      else if (age != AGE_MAX) older = age + 1'b1;
      else older = age;
    end
  endfunction

  always @(posedge clk) begin : p_age
    integer slot;
    if (!rst_n) begin
      age_act_reg   <= AGE_MAX;
      age_pre_reg   <= AGE_MAX;
      age_rd_reg    <= AGE_MAX;
      age_wr_reg    <= AGE_MAX;
      age_act_l_reg <= AGE_MAX;
      age_act_s_reg <= AGE_MAX;
      age_rd_l_reg  <= AGE_MAX;
      age_rd_s_reg  <= AGE_MAX;
      age_wr_l_reg  <= AGE_MAX;
      age_wr_s_reg  <= AGE_MAX;
      age_refab_reg <= AGE_MAX;
      age_srx_reg   <= AGE_MAX;
      age_refsb_reg <= AGE_MAX;
      age_rfmsb_reg <= AGE_MAX;
      age_sre_reg   <= AGE_MAX;
      for (slot = 0; slot < 5; slot = slot + 1) age_faw_reg[slot] <= AGE_MAX;
      sr_reg      <= 1'b0;
      sr_prev_reg <= 1'b0;
    end else begin
      age_act_reg   <= older(age_act_reg, act_bank);
      age_pre_reg   <= older(age_pre_reg, pre_bank);
      age_rd_reg    <= older(age_rd_reg, rd_bank);
      age_wr_reg    <= older(age_wr_reg, wr_bank);
      age_act_l_reg <= older(age_act_l_reg, act_same_bg);
      age_act_s_reg <= older(age_act_s_reg, act_rank && !act_same_bg);
      age_rd_l_reg  <= older(age_rd_l_reg, rd_rank && col_same_bg);
      age_rd_s_reg  <= older(age_rd_s_reg, rd_rank && !col_same_bg);
      age_wr_l_reg  <= older(age_wr_l_reg, wr_rank && col_same_bg);
      age_wr_s_reg  <= older(age_wr_s_reg, wr_rank && !col_same_bg);
      age_refab_reg <= older(age_refab_reg, refab_rank);
      age_srx_reg   <= older(age_srx_reg, srx_rank);
      age_refsb_reg <= older(age_refsb_reg, refsb_group);
      age_rfmsb_reg <= older(age_rfmsb_reg, rfmsb_group);
      age_sre_reg   <= older(age_sre_reg, sre_rank);
      age_faw_reg[0] <= older(age_faw_reg[0], act_rank);
      for (slot = 1; slot < 5; slot = slot + 1) begin
        age_faw_reg[slot] <= act_rank ? older(age_faw_reg[slot-1], 1'b0) :
            older(age_faw_reg[slot], 1'b0);
      end
      sr_prev_reg <= sr_reg;
      if (sre_rank) sr_reg <= 1'b1;
      else if (srx_rank) sr_reg <= 1'b0;
    end
  end

  // Legality vectors shown in the previous cycle
  reg act_ok_prev_reg = 1'b0;
  reg rd_ok_prev_reg = 1'b0;
  reg wr_ok_prev_reg = 1'b0;
  reg pre_ok_prev_reg = 1'b0;
  reg group_ok_prev_reg = 1'b0;
  reg rank_ok_prev_reg = 1'b0;

  always @(posedge clk) begin
    act_ok_prev_reg   <= rst_n && bank_act_ok[target];
    rd_ok_prev_reg    <= rst_n && bank_rd_ok[target];
    wr_ok_prev_reg    <= rst_n && bank_wr_ok[target];
    pre_ok_prev_reg   <= rst_n && bank_pre_ok[target];
    group_ok_prev_reg <= rst_n && group_ref_ok[t_group];
    rank_ok_prev_reg  <= rst_n && rank_ref_ok[t_rank_reg];
  end

  // Every vector is 0 in the reset cycle, so nothing issues in the cycle after
  // it. The load values are still at their reset values in that cycle.
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= !started_reg;

  always @(*) begin
    if (first_reg) assume (!s_row_valid && !s_col_valid);
  end

  // Commands to the target issue only where the vectors allow them. REF and
  // RFM follow the group or rank vector, SRE and SRX are not checked here.
  always @(*) begin
    if (act_bank) assume (act_ok_prev_reg);
    if (rd_bank) assume (rd_ok_prev_reg);
    if (wr_bank) assume (wr_ok_prev_reg);
    if (pre_bank) assume (pre_ok_prev_reg);
    if (refsb_group || rfmsb_group) assume (group_ok_prev_reg);
    if (refab_rank) assume (rank_ok_prev_reg);
  end

  // A spacing to the command of the previous cycle, or of the same cycle on
  // the other command bus, is the scheduler's to keep and is assumed here. For
  // tFAW, an ACT of the previous cycle leaves the vector counting only the
  // older ACTs, so with one the window is checked without it.
  function spaced;
    input [AGE_W-1:0] age;
    input [AGE_W-1:0] distance;
    begin
      spaced = age >= distance;
    end
  endfunction

  reg act_checks;
  reg col_checks_rd;
  reg col_checks_wr;
  reg pre_checks;
  reg ref_checks;
  reg act_near;
  reg rd_near;
  reg wr_near;
  reg pre_near;
  reg ref_near;

  always @(*) begin
    act_checks = spaced(age_act_reg, t_rc) && spaced(age_pre_reg, t_rp) &&
        spaced(age_act_l_reg, t_rrd_l) && spaced(age_act_s_reg, t_rrd_s) &&
        spaced(age_faw_reg[0] == 1 ? age_faw_reg[4] : age_faw_reg[3], t_faw) &&
        spaced(age_refab_reg, t_rfc1) && spaced(age_srx_reg, t_xs) &&
        spaced(age_refsb_reg, t_rfcsb) && spaced(age_rfmsb_reg, t_rfmsb) && !sr_reg;
    col_checks_rd = spaced(age_act_reg, t_rcd) && spaced(age_rd_l_reg, t_ccd_l) && spaced(
        age_rd_s_reg, t_ccd_s) && spaced(age_wr_l_reg, t_wtr_l) && spaced(age_wr_s_reg, t_wtr_s) &&
        spaced(age_refab_reg, t_rfc1) && spaced(age_srx_reg, t_xs) &&
        spaced(age_refsb_reg, t_rfcsb) && spaced(age_rfmsb_reg, t_rfmsb) && !sr_reg;
    col_checks_wr = spaced(age_act_reg, t_rcd) && spaced(age_wr_l_reg, t_ccd_l_wr) && spaced(
        age_wr_s_reg, t_ccd_s) && spaced(age_refab_reg, t_rfc1) && spaced(age_srx_reg, t_xs) &&
        spaced(age_refsb_reg, t_rfcsb) && spaced(age_rfmsb_reg, t_rfmsb) && !sr_reg;
    pre_checks = spaced(age_act_reg, t_ras) && spaced(age_rd_reg, t_rtp) &&
        spaced(age_wr_reg, t_wr) && spaced(age_refab_reg, t_rfc1) && spaced(age_srx_reg, t_xs) &&
        spaced(age_refsb_reg, t_rfcsb) && spaced(age_rfmsb_reg, t_rfmsb) && !sr_reg;
    ref_checks = spaced(age_pre_reg, t_rp) && spaced(age_refab_reg, t_rfc1) && spaced(
        age_srx_reg, t_xs) && spaced(age_refsb_reg, t_rfcsb) && spaced(age_rfmsb_reg, t_rfmsb);

    // The same checks, counting only commands of the previous cycle
    act_near = (age_sre_reg != 1) && (age_act_reg != 1 || t_rc <= 1) && (age_pre_reg != 1 || t_rp <= 1) &&
        (age_act_l_reg != 1 || t_rrd_l <= 1) && (age_act_s_reg != 1 || t_rrd_s <= 1) &&
        (age_faw_reg[0] != 1 || spaced(age_faw_reg[3], t_faw)) &&
        (age_refab_reg != 1 || t_rfc1 <= 1) && (age_srx_reg != 1 || t_xs <= 1) &&
        (age_refsb_reg != 1 || t_rfcsb <= 1) && (age_rfmsb_reg != 1 || t_rfmsb <= 1);
    rd_near = (age_sre_reg != 1) && (age_act_reg != 1 || t_rcd <= 1) && (age_rd_l_reg != 1 || t_ccd_l <= 1) &&
        (age_rd_s_reg != 1 || t_ccd_s <= 1) && (age_wr_l_reg != 1 || t_wtr_l <= 1) &&
        (age_wr_s_reg != 1 || t_wtr_s <= 1) && (age_refab_reg != 1 || t_rfc1 <= 1) &&
        (age_srx_reg != 1 || t_xs <= 1) && (age_refsb_reg != 1 || t_rfcsb <= 1) &&
        (age_rfmsb_reg != 1 || t_rfmsb <= 1);
    wr_near = (age_sre_reg != 1) && (age_act_reg != 1 || t_rcd <= 1) && (age_wr_l_reg != 1 || t_ccd_l_wr <= 1) &&
        (age_wr_s_reg != 1 || t_ccd_s <= 1) && (age_refab_reg != 1 || t_rfc1 <= 1) &&
        (age_srx_reg != 1 || t_xs <= 1) && (age_refsb_reg != 1 || t_rfcsb <= 1) &&
        (age_rfmsb_reg != 1 || t_rfmsb <= 1);
    pre_near = (age_sre_reg != 1) && (age_act_reg != 1 || t_ras <= 1) && (age_rd_reg != 1 || t_rtp <= 1) &&
        (age_wr_reg != 1 || t_wr <= 1) && (age_refab_reg != 1 || t_rfc1 <= 1) &&
        (age_srx_reg != 1 || t_xs <= 1) && (age_refsb_reg != 1 || t_rfcsb <= 1) &&
        (age_rfmsb_reg != 1 || t_rfmsb <= 1);
    ref_near = (age_pre_reg != 1 || t_rp <= 1) && (age_refab_reg != 1 || t_rfc1 <= 1) &&
        (age_srx_reg != 1 || t_xs <= 1) && (age_refsb_reg != 1 || t_rfcsb <= 1) &&
        (age_rfmsb_reg != 1 || t_rfmsb <= 1);
  end

  // The scheduler keeps the spacings to the previous cycle, the row and
  // column buses never address the target in the same cycle, and the target
  // refreshes no rank in self-refresh. The rank vector stands for SRX while the
  // rank is in self-refresh, so a REFab also needs the rank out of it when the
  // vector was made.
  always @(*) begin
    if (act_bank) assume (act_near);
    if (rd_bank) assume (rd_near);
    if (wr_bank) assume (wr_near);
    if (pre_bank) assume (pre_near);
    if (refresh_bank) assume (ref_near);
    assume (!(col_bank && (act_bank || pre_bank || refresh_bank)));
    if (refresh_bank) assume (!sr_reg && !sr_prev_reg);
  end

  a_act :
  assert property (@(posedge clk) !started_reg || !act_bank || act_checks);
  a_rd :
  assert property (@(posedge clk) !started_reg || !rd_bank || col_checks_rd);
  a_wr :
  assert property (@(posedge clk) !started_reg || !wr_bank || col_checks_wr);
  a_pre :
  assert property (@(posedge clk) !started_reg || !pre_bank || pre_checks);
  a_refresh :
  assert property (@(posedge clk) !started_reg || !refresh_bank || ref_checks);

  // Induction lemma: the self-refresh state of the target rank
  a_sr_state :
  assert property (@(posedge clk) !started_reg || sr_reg == dut.sr_reg[t_rank_reg]);

endmodule
