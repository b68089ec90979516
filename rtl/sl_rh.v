// Row-hammer control of one subchannel
//
// We watch the row commands the scheduler issues. The activation counts ask
// for refresh management (sl_rh_raa), the frequent-row tracker finds
// aggressor rows (sl_rh_mg), and the victim refresh of each aggressor is
// handed to the scheduler (sl_rh_vr). BANK_MIT counts every RFM covering a
// bank and every finished victim refresh of it.

`include "sl_defs.vh"

module sl_rh (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,

    // Issued row command
    input wire                     s_row_valid,
    input wire [`SL_DFI_CMD_W-1:0] s_row_cmd,
    input wire [   `SL_RANK_W-1:0] s_row_rank,
    input wire [     `SL_BG_W-1:0] s_row_bg,
    input wire [     `SL_BA_W-1:0] s_row_ba,
    input wire [    `SL_ROW_W-1:0] s_row_row,
    input wire                     s_row_ab,

    // Refresh management
    output wire                  m_rfm_valid,
    output wire [`SL_RANK_W-1:0] m_rfm_rank,
    output wire [  `SL_BA_W-1:0] m_rfm_ba,
    output wire                  m_rfm_force,
    input  wire                  m_rfm_done,

    // Victim refresh
    output wire                     m_vr_valid,
    output wire [   `SL_BANK_W-1:0] m_vr_bank,
    output wire [    `SL_ROW_W-1:0] m_vr_row,
    output wire [`SL_NUM_BANKS-1:0] m_vr_hot,
    input  wire                     m_vr_done,

    // Holds towards the scheduler
    output wire [          `SL_NUM_BANKS-1:0] rh_act_hold,
    output wire [          `SL_NUM_BANKS-1:0] rh_agg_valid,
    output wire [`SL_NUM_BANKS*`SL_ROW_W-1:0] rh_agg_row,
    input  wire [          `SL_NUM_BANKS-1:0] vr_prefer,

    // Arbiter and refresh unit
    output wire                  mit_charge,
    output wire [`SL_NUM_SB-1:0] rfm_pend,
    input  wire [`SL_NUM_SB-1:0] ref_soon,

    // Settings; only the fields named here are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*`SL_APB_DATA_W-1:0] cfg_rh,
    input wire [  `SL_APB_DATA_W-1:0] cfg_tim6,
    input wire [  `SL_APB_DATA_W-1:0] cfg_map_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Mitigation counters, read one cycle after the index
    input  wire [`SL_BANK_W-1:0] cnt_idx,
    output wire [ `SL_CNT_W-1:0] cnt_mit
);

  localparam NB = `SL_NUM_BANKS;
  localparam BW = `SL_BANK_W;
  localparam RW = `SL_ROW_W;
  localparam DW = `SL_APB_DATA_W;

  // Reserved bits of the row-hammer registers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           DW-1:0] rh_cfg0 = cfg_rh[0+:DW];
  wire [           DW-1:0] rh_cfg1 = cfg_rh[DW+:DW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     cfg_en = rh_cfg0[`SL_RH_CFG0_EN];

  // Row commands arrive late in the cycle and are registered on entry
  reg                      e_valid_reg;
  reg  [`SL_DFI_CMD_W-1:0] e_cmd_reg;
  reg  [           BW-1:0] e_bank_reg;
  reg  [           RW-1:0] e_row_reg;
  reg                      e_ab_reg;
  reg                      e_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
      e_cmd_reg   <= `SL_CMD_NOP;
      e_bank_reg  <= {BW{1'b0}};
      e_row_reg   <= {RW{1'b0}};
      e_ab_reg    <= 1'b0;
      e_en_reg    <= 1'b0;
    end else begin
      e_valid_reg <= s_row_valid;
      e_cmd_reg   <= s_row_cmd;
      e_bank_reg  <= {s_row_rank, s_row_bg, s_row_ba};
      e_row_reg   <= s_row_row;
      e_ab_reg    <= s_row_ab;
      e_en_reg    <= cfg_en;
    end
  end

  wire lower_now = s_row_valid & ((s_row_cmd == `SL_CMD_REF) | (s_row_cmd == `SL_CMD_RFM));
  wire e_act = e_valid_reg & e_en_reg & (e_cmd_reg == `SL_CMD_ACT);
  wire e_rfm = e_valid_reg & (e_cmd_reg == `SL_CMD_RFM);

  // Highest row in use, from the map's row bits
  reg [RW-1:0] row_top_reg;
  wire [4:0] row_bits = cfg_map_cfg[`SL_MAP_CFG_ROW_BITS];

  always @(posedge clk) begin
    if (!rst_n) row_top_reg <= {RW{1'b1}};
    else if (row_bits >= RW) row_top_reg <= {RW{1'b1}};
    else row_top_reg <= ({{(RW - 1) {1'b0}}, 1'b1} << row_bits) - 1'b1;
  end

  // Activation counts
  sl_rh_raa u_raa (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (e_valid_reg),
      .cmd        (e_cmd_reg),
      .cmd_bank   (e_bank_reg),
      .cmd_ab     (e_ab_reg),
      .cmd_en     (e_en_reg),
      .lower_now  (lower_now),
      .cfg_en     (cfg_en),
      .cfg_imt    (rh_cfg0[`SL_RH_CFG0_RAA_IMT]),
      .cfg_mmt    (rh_cfg0[`SL_RH_CFG0_RAA_MMT]),
      .m_rfm_valid(m_rfm_valid),
      .m_rfm_rank (m_rfm_rank),
      .m_rfm_ba   (m_rfm_ba),
      .m_rfm_force(m_rfm_force),
      .m_rfm_done (m_rfm_done),
      .ref_soon   (ref_soon),
      .rfm_pend   (rfm_pend),
      .act_hold   (rh_act_hold)
  );

  // Frequent-row tracker
  wire          trig_valid;
  wire [BW-1:0] trig_bank;
  wire [RW-1:0] trig_row;
  wire          fin_valid;
  wire [BW-1:0] fin_bank;

  sl_rh_mg u_mg (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl_enable  (ctrl_enable),
      .act_valid    (e_act),
      .act_bank     (e_bank_reg),
      .act_row      (e_row_reg),
      .fin_valid    (fin_valid),
      .fin_bank     (fin_bank),
      .cfg_en       (cfg_en),
      .cfg_thresh   (rh_cfg1[`SL_RH_CFG1_MG_THRESH]),
      .cfg_refw_mult(rh_cfg1[`SL_RH_CFG1_REFW_MULT]),
      .cfg_refi     (cfg_tim6[`SL_TIM6_REFI]),
      .trig_valid   (trig_valid),
      .trig_bank    (trig_bank),
      .trig_row     (trig_row)
  );

  // Victim refresh
  sl_rh_vr u_vr (
      .clk       (clk),
      .rst_n     (rst_n),
      .trig_valid(trig_valid),
      .trig_bank (trig_bank),
      .trig_row  (trig_row),
      .row_top   (row_top_reg),
      .prefer    (vr_prefer),
      .m_vr_valid(m_vr_valid),
      .m_vr_bank (m_vr_bank),
      .m_vr_row  (m_vr_row),
      .m_vr_done (m_vr_done),
      .m_vr_hot  (m_vr_hot),
      .agg_valid (rh_agg_valid),
      .agg_row   (rh_agg_row),
      .fin_valid (fin_valid),
      .fin_bank  (fin_bank)
  );

  // Mitigation counters. The banks hit are decoded and registered first, and
  // each counter adds a cycle later, as the activate counters of sl_bank do.
  reg     [       NB-1:0] rfm_hot_reg;
  reg     [       NB-1:0] mit_hot_reg;
  reg                     mit_charge_reg;
  reg     [`SL_CNT_W-1:0] mit_count_reg  [0:NB-1];
  reg     [`SL_CNT_W-1:0] cnt_mit_reg;
  reg     [       NB-1:0] rfm_hot_next;
  reg     [       NB-1:0] mit_hot_next;
  integer                 b;
  integer                 c;

  always @* begin
    for (b = 0; b < NB; b = b + 1) begin
      rfm_hot_next[b] = e_rfm && (e_bank_reg[`SL_BANK_RANK] == b[`SL_BANK_RANK]) &&
          (e_ab_reg || (e_bank_reg[`SL_BANK_BA] == b[`SL_BANK_BA]));
      mit_hot_next[b] = fin_valid && (fin_bank == b[BW-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rfm_hot_reg    <= {NB{1'b0}};
      mit_hot_reg    <= {NB{1'b0}};
      mit_charge_reg <= 1'b0;
      for (c = 0; c < NB; c = c + 1) begin
        mit_count_reg[c] <= {`SL_CNT_W{1'b0}};
      end
      cnt_mit_reg <= {`SL_CNT_W{1'b0}};
    end else begin
      rfm_hot_reg    <= rfm_hot_next;
      mit_hot_reg    <= mit_hot_next;
      mit_charge_reg <= fin_valid;
      for (c = 0; c < NB; c = c + 1) begin
        mit_count_reg[c] <= mit_count_reg[c] + {{(`SL_CNT_W - 2) {1'b0}}, rfm_hot_reg[c] & mit_hot_reg[c],
                                                 rfm_hot_reg[c] ^ mit_hot_reg[c]};
      end
      cnt_mit_reg <= mit_count_reg[cnt_idx];
    end
  end

  assign mit_charge = mit_charge_reg;
  assign cnt_mit    = cnt_mit_reg;

endmodule
