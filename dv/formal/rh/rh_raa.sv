// Formal wrapper of sl_rh: activation counts against the ACT holds and the forced RFM

`include "sl_defs.vh"

module sl_rh_fv (
    input wire                     clk,
    input wire                     rst_in,
    input wire                     ctrl_enable,
    input wire                     s_row_valid,
    input wire [`SL_DFI_CMD_W-1:0] s_row_cmd,
    input wire [   `SL_RANK_W-1:0] s_row_rank,
    input wire [     `SL_BG_W-1:0] s_row_bg,
    input wire [     `SL_BA_W-1:0] s_row_ba,
    input wire [    `SL_ROW_W-1:0] s_row_row,
    input wire                     s_row_ab,
    input wire                     m_rfm_done,
    input wire                     m_vr_done,
    input wire [   `SL_NUM_SB-1:0] ref_soon,
    input wire [   `SL_BANK_W-1:0] cnt_idx
);

  localparam NB = `SL_NUM_BANKS;
  localparam NG = `SL_NUM_SB;
  localparam CW = `SL_RAA_W;
  localparam BW = `SL_BANK_W;
  localparam [CW-1:0] COUNT_MAX = {CW{1'b1}};

  // Settings: symbolic, constant
  reg [2*`SL_APB_DATA_W-1:0] cfg_rh_reg;
  reg [  `SL_APB_DATA_W-1:0] cfg_tim6_reg;
  reg [  `SL_APB_DATA_W-1:0] cfg_map_cfg_reg;

  always @(posedge clk) begin
    cfg_rh_reg      <= cfg_rh_reg;
    cfg_tim6_reg    <= cfg_tim6_reg;
    cfg_map_cfg_reg <= cfg_map_cfg_reg;
  end

  wire          cfg_en = cfg_rh_reg[`SL_RH_CFG0_EN];
  wire [CW-1:0] imt = cfg_rh_reg[`SL_RH_CFG0_RAA_IMT];
  wire [CW-1:0] mmt = cfg_rh_reg[`SL_RH_CFG0_RAA_MMT];
  wire          checks_on = cfg_en && (imt != 0) && (mmt != 0);

  // Reset in the first cycle, then whenever the environment asks
  reg           started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire                    rst_n = started_reg & rst_in;

  wire                    m_rfm_valid;
  wire [  `SL_RANK_W-1:0] m_rfm_rank;
  wire [    `SL_BA_W-1:0] m_rfm_ba;
  wire                    m_rfm_force;
  wire                    m_vr_valid;
  wire [  `SL_BANK_W-1:0] m_vr_bank;
  wire [   `SL_ROW_W-1:0] m_vr_row;
  wire [          NB-1:0] rh_act_hold;
  wire [          NB-1:0] rh_agg_valid;
  wire [NB*`SL_ROW_W-1:0] rh_agg_row;
  wire                    mit_charge;
  wire [          NG-1:0] rfm_pend;
  wire [   `SL_CNT_W-1:0] cnt_mit;

  sl_rh dut (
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
      .m_rfm_valid (m_rfm_valid),
      .m_rfm_rank  (m_rfm_rank),
      .m_rfm_ba    (m_rfm_ba),
      .m_rfm_force (m_rfm_force),
      .m_rfm_done  (m_rfm_done),
      .m_vr_valid  (m_vr_valid),
      .m_vr_bank   (m_vr_bank),
      .m_vr_row    (m_vr_row),
      .m_vr_done   (m_vr_done),
      .rh_act_hold (rh_act_hold),
      .rh_agg_valid(rh_agg_valid),
      .rh_agg_row  (rh_agg_row),
      .mit_charge  (mit_charge),
      .rfm_pend    (rfm_pend),
      .ref_soon    (ref_soon),
      .cfg_rh      (cfg_rh_reg),
      .cfg_tim6    (cfg_tim6_reg),
      .cfg_map_cfg (cfg_map_cfg_reg),
      .cnt_idx     (cnt_idx),
      .cnt_mit     (cnt_mit)
  );

  // Shadow counts, one cycle behind the issue bus as the unit's entry register
  reg                     cmd_valid_reg;
  reg [`SL_DFI_CMD_W-1:0] cmd_reg;
  reg [           BW-1:0] cmd_bank_reg;
  reg                     cmd_ab_reg;
  reg                     cmd_en_reg;
  reg [        NB*CW-1:0] shadow_reg;
  reg [        NB*CW-1:0] shadow_next;

  always @(*) begin : p_shadow
    integer bank;
    reg [CW-1:0] count;
    reg covered;
    shadow_next = shadow_reg;
    for (bank = 0; bank < NB; bank = bank + 1) begin
      count = shadow_reg[bank*CW+:CW];
      covered = (cmd_bank_reg[`SL_BANK_RANK] == bank[`SL_BANK_RANK]) &&
          (cmd_ab_reg || cmd_bank_reg[`SL_BANK_BA] == bank[`SL_BANK_BA]);
      if (cmd_valid_reg && cmd_en_reg && cmd_reg == `SL_CMD_ACT && cmd_bank_reg == bank) begin
        if (count != COUNT_MAX) shadow_next[bank*CW+:CW] = count + 1'b1;
      end else if (cmd_valid_reg && cmd_en_reg && covered &&
                   (cmd_reg == `SL_CMD_REF || cmd_reg == `SL_CMD_RFM)) begin
        shadow_next[bank*CW+:CW] = (count > imt) ? count - imt : {CW{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg <= 1'b0;
      cmd_en_reg    <= 1'b0;
      shadow_reg    <= {NB * CW{1'b0}};
    end else begin
      cmd_valid_reg <= s_row_valid;
      cmd_en_reg    <= cfg_en;
      shadow_reg    <= shadow_next;
    end
    cmd_reg      <= s_row_cmd;
    cmd_bank_reg <= {s_row_rank, s_row_bg, s_row_ba};
    cmd_ab_reg   <= s_row_ab;
  end

  // Banks and groups at the MMT
  reg [NB-1:0] at_mmt;
  reg [NG-1:0] group_at_mmt;

  always @(*) begin : p_at_mmt
    integer bank;
    group_at_mmt = {NG{1'b0}};
    for (bank = 0; bank < NB; bank = bank + 1) begin
      at_mmt[bank] = checks_on && (shadow_reg[bank*CW+:CW] >= mmt);
      if (at_mmt[bank]) group_at_mmt[{bank[`SL_BANK_RANK], bank[`SL_BANK_BA]}] = 1'b1;
    end
  end

  // Previous cycle, for the registered request
  reg           forced_prev_reg;
  reg  [NG-1:0] group_at_mmt_prev_reg;
  reg           blocked_prev_reg;
  reg           lower_prev_reg;
  wire          lower_now = s_row_valid && (s_row_cmd == `SL_CMD_REF || s_row_cmd == `SL_CMD_RFM);

  always @(posedge clk) begin
    if (!rst_n) begin
      forced_prev_reg  <= 1'b0;
      blocked_prev_reg <= 1'b1;
      lower_prev_reg   <= 1'b0;
    end else begin
      forced_prev_reg  <= |(group_at_mmt & ~ref_soon);
      blocked_prev_reg <= lower_now || lower_prev_reg || m_rfm_done;
      lower_prev_reg   <= lower_now;
    end
    group_at_mmt_prev_reg <= group_at_mmt;
  end

  // The ACTs of a bank are held exactly while its count is at or above the MMT
  a_hold :
  assert property (@(posedge clk) !started_reg || rh_act_hold == at_mmt);

  // A group at the MMT that the refresh unit did not warn about gets a forced
  // RFM, unless a REF, RFM or done of the last two cycles holds requests off
  a_forced :
  assert property (@(posedge clk) !started_reg || !forced_prev_reg || blocked_prev_reg ||
      (m_rfm_valid && m_rfm_force && group_at_mmt_prev_reg[{m_rfm_rank, m_rfm_ba}]));
  a_force_only_at_mmt :
  assert property (@(posedge clk) !started_reg || !(m_rfm_valid && m_rfm_force) ||
      group_at_mmt_prev_reg[{m_rfm_rank, m_rfm_ba}]);

  // Induction lemma: the unit's counts are the shadow counts
  a_counts :
  assert property (@(posedge clk) !started_reg || dut.u_raa.count_reg == shadow_reg);

endmodule
