// Bank timing: legality of the next cycle for every bank, group and rank
//
// Every timing constraint is a down-counter that an issued command loads with
// the larger of its current value and the new distance. Per bank we keep the
// earliest ACT, RD/WR (tRCD), PRE and refresh (closed for tRP) counters, per
// rank and bank group the tRRD and column spacings, and per rank the tFAW ring,
// the refresh and self-refresh blocks. The vectors look one cycle ahead: those
// shown in cycle t hold for a command in cycle t+1 and count the commands up to
// t-1, because the scheduler issues a cycle after it reads them. The commands
// arrive late in the cycle, so they are registered and loaded into the counters
// one cycle later, and in their own cycle they only clear the legality bits
// that they block two or more cycles ahead. Those bits are registered as
// separate bank, group and rank factors, and the vectors are their AND.
// Beside legality we tell per bank whether a column command to another rank
// two cycles on would push back the bank's earliest RD, from a second set of
// counters that only the bank's own rank loads.

`include "sl_defs.vh"

module sl_bank (
    input wire clk,
    input wire rst_n,

    // Issued commands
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

    // Legality for the next cycle, from registered factors
    output wire [`SL_NUM_BANKS-1:0] bank_act_ok,
    output wire [`SL_NUM_BANKS-1:0] bank_rd_ok,
    output wire [`SL_NUM_BANKS-1:0] bank_wr_ok,
    output wire [`SL_NUM_BANKS-1:0] bank_pre_ok,
    output wire [   `SL_NUM_SB-1:0] group_ref_ok,
    output wire [`SL_NUM_RANKS-1:0] rank_ref_ok,

    // Own-rank RD timing ends within the rank switch of a column command to
    // another rank in the cycle after next
    output wire [`SL_NUM_BANKS-1:0] bank_rd_near,

    // Timing set
    input wire [`SL_APB_DATA_W-1:0] cfg_tim0,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim1,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim2,
    input wire [`SL_APB_DATA_W-1:0] cfg_tim3,
    // WL and the reserved bits of TIM4 are not bank timing
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SL_APB_DATA_W-1:0] cfg_tim4,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SL_APB_DATA_W-1:0] cfg_tim5,

    // Activate counters, read one cycle after the index
    input  wire [`SL_BANK_W-1:0] cnt_idx,
    output wire [ `SL_CNT_W-1:0] cnt_act
);

  localparam NUM_BG_ALL = `SL_NUM_RANKS << `SL_BG_W;
  localparam NUM_BG = 1 << `SL_BG_W;
  localparam NUM_BA = 1 << `SL_BA_W;
  localparam NUM_FAW = 4;
  localparam BANKS_PER_RANK = `SL_NUM_BANKS / `SL_NUM_RANKS;
  localparam [`SL_T_W-1:0] TWO = 2;
  localparam [`SL_T_LONG_W-1:0] TWO_LONG = 2;

  // A distance D is loaded as D-2: the counter is first seen one cycle after the
  // command and the vectors look one more cycle ahead. The command of the next
  // cycle (distance 1) is left to the scheduler's stage-2 drops.
  function [`SL_T_W-1:0] less2;
    input [`SL_T_W-1:0] distance;
    begin
      less2 = (distance <= TWO) ? {`SL_T_W{1'b0}} : distance - TWO;
    end
  endfunction

  function [`SL_T_W-1:0] beyond;
    input [`SL_T_W-1:0] value;
    input [`SL_T_W-1:0] base;
    begin
      beyond = (value > base) ? value - base : {`SL_T_W{1'b0}};
    end
  endfunction

  function [`SL_T_LONG_W-1:0] beyond_long;
    input [`SL_T_LONG_W-1:0] value;
    input [`SL_T_LONG_W-1:0] base;
    begin
      beyond_long = (value > base) ? value - base : {`SL_T_LONG_W{1'b0}};
    end
  endfunction

  function [`SL_T_LONG_W-1:0] less2_long;
    input [`SL_T_LONG_W-1:0] distance;
    begin
      less2_long = (distance <= TWO_LONG) ? {`SL_T_LONG_W{1'b0}} : distance - TWO_LONG;
    end
  endfunction

  // Load values, registered because the timing set only changes while disabled
  wire [`SL_T_W-1:0] load_rcd_next = less2(cfg_tim0[`SL_TIM0_RCD]);
  wire [`SL_T_W-1:0] load_rp_next = less2(cfg_tim0[`SL_TIM0_RP]);
  wire [`SL_T_W-1:0] load_ras_next = less2(cfg_tim0[`SL_TIM0_RAS]);
  wire [`SL_T_W-1:0] load_rc_next = less2(cfg_tim0[`SL_TIM0_RC]);
  wire [`SL_T_W-1:0] load_rrd_s_next = less2(cfg_tim1[`SL_TIM1_RRD_S]);
  wire [`SL_T_W-1:0] load_rrd_l_next = less2(cfg_tim1[`SL_TIM1_RRD_L]);
  wire [`SL_T_W-1:0] load_ccd_s_next = less2(cfg_tim1[`SL_TIM1_CCD_S]);
  wire [`SL_T_W-1:0] load_ccd_l_next = less2(cfg_tim1[`SL_TIM1_CCD_L]);
  wire [`SL_T_W-1:0] load_ccd_l_wr_next = less2(cfg_tim2[`SL_TIM2_CCD_L_WR]);
  wire [`SL_T_W-1:0] load_wtr_s_next = less2(cfg_tim2[`SL_TIM2_WTR_S]);
  wire [`SL_T_W-1:0] load_wtr_l_next = less2(cfg_tim2[`SL_TIM2_WTR_L]);
  wire [`SL_T_W-1:0] load_rtp_next = less2(cfg_tim2[`SL_TIM2_RTP]);
  wire [`SL_T_W-1:0] load_wr_next = less2(cfg_tim3[`SL_TIM3_WR]);
  wire [`SL_T_W-1:0] load_faw_next = less2(cfg_tim3[`SL_TIM3_FAW]);
  wire [`SL_T_W-1:0] load_rtw_next = less2(cfg_tim3[`SL_TIM3_RTW]);
  wire [`SL_T_W-1:0] load_rtr_next = less2(cfg_tim3[`SL_TIM3_RTR]);
  wire [`SL_T_W-1:0] load_rfcsb_next = less2(cfg_tim4[`SL_TIM4_RFCSB]);
  wire [`SL_T_W-1:0] load_rfmsb_next = less2(cfg_tim4[`SL_TIM4_RFMSB]);
  wire [`SL_T_LONG_W-1:0] load_rfc1_next = less2_long(cfg_tim5[`SL_TIM5_RFC1]);
  wire [`SL_T_LONG_W-1:0] load_xs_next = less2_long(cfg_tim5[`SL_TIM5_XS]);
  wire [`SL_T_W-1:0] load_rtw_rank_next = (load_rtw_next > load_rtr_next) ? load_rtw_next : load_rtr_next;

  // Near loads. A column command to another rank in cycle t+2 holds this
  // rank's RDs up to cycle t+1+RTR (RTR taken as at least 2, because no two
  // column commands are adjacent). Counting against the load value of RTR, a
  // load D-2 is near once it has come down to RTR+1, so the near counters
  // take every load less RTR and read free at the same threshold of 1.
  wire [`SL_T_W-1:0] near_base_next = load_rtr_next + TWO;
  wire [`SL_T_W-1:0] load_rcd_far_next = beyond(load_rcd_next, near_base_next);
  wire [`SL_T_W-1:0] load_ccd_s_far_next = beyond(load_ccd_s_next, near_base_next);
  wire [`SL_T_W-1:0] load_ccd_l_far_next = beyond(load_ccd_l_next, near_base_next);
  wire [`SL_T_W-1:0] load_wtr_s_far_next = beyond(load_wtr_s_next, near_base_next);
  wire [`SL_T_W-1:0] load_wtr_l_far_next = beyond(load_wtr_l_next, near_base_next);
  wire [`SL_T_W-1:0] load_rfcsb_far_next = beyond(load_rfcsb_next, near_base_next);
  wire [`SL_T_W-1:0] load_rfmsb_far_next = beyond(load_rfmsb_next, near_base_next);
  wire [`SL_T_LONG_W-1:0] load_rfc1_far_next = beyond_long(
      load_rfc1_next, {{(`SL_T_LONG_W - `SL_T_W) {1'b0}}, near_base_next}
  );
  wire [`SL_T_LONG_W-1:0] load_xs_far_next = beyond_long(
      load_xs_next, {{(`SL_T_LONG_W - `SL_T_W) {1'b0}}, near_base_next}
  );
  reg [`SL_T_W-1:0] load_rcd_reg;
  reg [`SL_T_W-1:0] load_rp_reg;
  reg [`SL_T_W-1:0] load_ras_reg;
  reg [`SL_T_W-1:0] load_rc_reg;
  reg [`SL_T_W-1:0] load_rrd_s_reg;
  reg [`SL_T_W-1:0] load_rrd_l_reg;
  reg [`SL_T_W-1:0] load_ccd_s_reg;
  reg [`SL_T_W-1:0] load_ccd_l_reg;
  reg [`SL_T_W-1:0] load_ccd_l_wr_reg;
  reg [`SL_T_W-1:0] load_wtr_s_reg;
  reg [`SL_T_W-1:0] load_wtr_l_reg;
  reg [`SL_T_W-1:0] load_rtp_reg;
  reg [`SL_T_W-1:0] load_wr_reg;
  reg [`SL_T_W-1:0] load_faw_reg;
  reg [`SL_T_W-1:0] load_rtw_reg;
  reg [`SL_T_W-1:0] load_rtr_reg;
  reg [`SL_T_W-1:0] load_rfcsb_reg;
  reg [`SL_T_W-1:0] load_rfmsb_reg;
  reg [`SL_T_LONG_W-1:0] load_rfc1_reg;
  reg [`SL_T_LONG_W-1:0] load_xs_reg;
  reg [`SL_T_W-1:0] load_rtw_rank_reg;
  reg [`SL_T_W-1:0] load_rcd_far_reg;
  reg [`SL_T_W-1:0] load_ccd_s_far_reg;
  reg [`SL_T_W-1:0] load_ccd_l_far_reg;
  reg [`SL_T_W-1:0] load_wtr_s_far_reg;
  reg [`SL_T_W-1:0] load_wtr_l_far_reg;
  reg [`SL_T_W-1:0] load_rfcsb_far_reg;
  reg [`SL_T_W-1:0] load_rfmsb_far_reg;
  reg [`SL_T_LONG_W-1:0] load_rfc1_far_reg;
  reg [`SL_T_LONG_W-1:0] load_xs_far_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_rcd_reg <= {`SL_T_W{1'b0}};
      load_rp_reg <= {`SL_T_W{1'b0}};
      load_ras_reg <= {`SL_T_W{1'b0}};
      load_rc_reg <= {`SL_T_W{1'b0}};
      load_rrd_s_reg <= {`SL_T_W{1'b0}};
      load_rrd_l_reg <= {`SL_T_W{1'b0}};
      load_ccd_s_reg <= {`SL_T_W{1'b0}};
      load_ccd_l_reg <= {`SL_T_W{1'b0}};
      load_ccd_l_wr_reg <= {`SL_T_W{1'b0}};
      load_wtr_s_reg <= {`SL_T_W{1'b0}};
      load_wtr_l_reg <= {`SL_T_W{1'b0}};
      load_rtp_reg <= {`SL_T_W{1'b0}};
      load_wr_reg <= {`SL_T_W{1'b0}};
      load_faw_reg <= {`SL_T_W{1'b0}};
      load_rtw_reg <= {`SL_T_W{1'b0}};
      load_rtr_reg <= {`SL_T_W{1'b0}};
      load_rfcsb_reg <= {`SL_T_W{1'b0}};
      load_rfmsb_reg <= {`SL_T_W{1'b0}};
      load_rfc1_reg <= {`SL_T_LONG_W{1'b0}};
      load_xs_reg <= {`SL_T_LONG_W{1'b0}};
      load_rtw_rank_reg <= {`SL_T_W{1'b0}};
      load_rcd_far_reg <= {`SL_T_W{1'b0}};
      load_ccd_s_far_reg <= {`SL_T_W{1'b0}};
      load_ccd_l_far_reg <= {`SL_T_W{1'b0}};
      load_wtr_s_far_reg <= {`SL_T_W{1'b0}};
      load_wtr_l_far_reg <= {`SL_T_W{1'b0}};
      load_rfcsb_far_reg <= {`SL_T_W{1'b0}};
      load_rfmsb_far_reg <= {`SL_T_W{1'b0}};
      load_rfc1_far_reg <= {`SL_T_LONG_W{1'b0}};
      load_xs_far_reg <= {`SL_T_LONG_W{1'b0}};
    end else begin
      load_rcd_reg <= load_rcd_next;
      load_rp_reg <= load_rp_next;
      load_ras_reg <= load_ras_next;
      load_rc_reg <= load_rc_next;
      load_rrd_s_reg <= load_rrd_s_next;
      load_rrd_l_reg <= load_rrd_l_next;
      load_ccd_s_reg <= load_ccd_s_next;
      load_ccd_l_reg <= load_ccd_l_next;
      load_ccd_l_wr_reg <= load_ccd_l_wr_next;
      load_wtr_s_reg <= load_wtr_s_next;
      load_wtr_l_reg <= load_wtr_l_next;
      load_rtp_reg <= load_rtp_next;
      load_wr_reg <= load_wr_next;
      load_faw_reg <= load_faw_next;
      load_rtw_reg <= load_rtw_next;
      load_rtr_reg <= load_rtr_next;
      load_rfcsb_reg <= load_rfcsb_next;
      load_rfmsb_reg <= load_rfmsb_next;
      load_rfc1_reg <= load_rfc1_next;
      load_xs_reg <= load_xs_next;
      load_rtw_rank_reg <= load_rtw_rank_next;
      load_rcd_far_reg <= load_rcd_far_next;
      load_ccd_s_far_reg <= load_ccd_s_far_next;
      load_ccd_l_far_reg <= load_ccd_l_far_next;
      load_wtr_s_far_reg <= load_wtr_s_far_next;
      load_wtr_l_far_reg <= load_wtr_l_far_next;
      load_rfcsb_far_reg <= load_rfcsb_far_next;
      load_rfmsb_far_reg <= load_rfmsb_far_next;
      load_rfc1_far_reg <= load_rfc1_far_next;
      load_xs_far_reg <= load_xs_far_next;
    end
  end

  wire [     `SL_T_W-1:0] load_rcd = load_rcd_reg;
  wire [     `SL_T_W-1:0] load_rp = load_rp_reg;
  wire [     `SL_T_W-1:0] load_ras = load_ras_reg;
  wire [     `SL_T_W-1:0] load_rc = load_rc_reg;
  wire [     `SL_T_W-1:0] load_rrd_s = load_rrd_s_reg;
  wire [     `SL_T_W-1:0] load_rrd_l = load_rrd_l_reg;
  wire [     `SL_T_W-1:0] load_ccd_s = load_ccd_s_reg;
  wire [     `SL_T_W-1:0] load_ccd_l = load_ccd_l_reg;
  wire [     `SL_T_W-1:0] load_ccd_l_wr = load_ccd_l_wr_reg;
  wire [     `SL_T_W-1:0] load_wtr_s = load_wtr_s_reg;
  wire [     `SL_T_W-1:0] load_wtr_l = load_wtr_l_reg;
  wire [     `SL_T_W-1:0] load_rtp = load_rtp_reg;
  wire [     `SL_T_W-1:0] load_wr = load_wr_reg;
  wire [     `SL_T_W-1:0] load_faw = load_faw_reg;
  wire [     `SL_T_W-1:0] load_rtw = load_rtw_reg;
  wire [     `SL_T_W-1:0] load_rtr = load_rtr_reg;
  wire [     `SL_T_W-1:0] load_rfcsb = load_rfcsb_reg;
  wire [     `SL_T_W-1:0] load_rfmsb = load_rfmsb_reg;
  wire [`SL_T_LONG_W-1:0] load_rfc1 = load_rfc1_reg;
  wire [`SL_T_LONG_W-1:0] load_xs = load_xs_reg;
  wire [     `SL_T_W-1:0] load_rtw_rank = load_rtw_rank_reg;

  // Distances that still block two cycles after their command
  wire                    block_rcd = load_rcd != {`SL_T_W{1'b0}};
  wire                    block_rp = load_rp != {`SL_T_W{1'b0}};
  wire                    block_ras = load_ras != {`SL_T_W{1'b0}};
  wire                    block_rc = load_rc != {`SL_T_W{1'b0}};
  wire                    block_rrd_s = load_rrd_s != {`SL_T_W{1'b0}};
  wire                    block_rrd_l = load_rrd_l != {`SL_T_W{1'b0}};
  wire                    block_ccd_s = load_ccd_s != {`SL_T_W{1'b0}};
  wire                    block_ccd_l = load_ccd_l != {`SL_T_W{1'b0}};
  wire                    block_ccd_l_wr = load_ccd_l_wr != {`SL_T_W{1'b0}};
  wire                    block_wtr_s = load_wtr_s != {`SL_T_W{1'b0}};
  wire                    block_wtr_l = load_wtr_l != {`SL_T_W{1'b0}};
  wire                    block_rtp = load_rtp != {`SL_T_W{1'b0}};
  wire                    block_wr = load_wr != {`SL_T_W{1'b0}};
  wire                    block_rtw = load_rtw != {`SL_T_W{1'b0}};
  wire                    block_rtr = load_rtr != {`SL_T_W{1'b0}};
  wire                    block_rfcsb = load_rfcsb != {`SL_T_W{1'b0}};
  wire                    block_rfmsb = load_rfmsb != {`SL_T_W{1'b0}};
  wire                    block_rfc1 = load_rfc1 != {`SL_T_LONG_W{1'b0}};
  wire                    block_xs = load_xs != {`SL_T_LONG_W{1'b0}};
  wire                    block_rtw_rank = load_rtw_rank != {`SL_T_W{1'b0}};
  wire                    far_rcd = load_rcd_far_reg != {`SL_T_W{1'b0}};
  wire                    far_ccd_s = load_ccd_s_far_reg != {`SL_T_W{1'b0}};
  wire                    far_ccd_l = load_ccd_l_far_reg != {`SL_T_W{1'b0}};
  wire                    far_wtr_s = load_wtr_s_far_reg != {`SL_T_W{1'b0}};
  wire                    far_wtr_l = load_wtr_l_far_reg != {`SL_T_W{1'b0}};
  wire                    far_rfcsb = load_rfcsb_far_reg != {`SL_T_W{1'b0}};
  wire                    far_rfmsb = load_rfmsb_far_reg != {`SL_T_W{1'b0}};
  wire                    far_rfc1 = load_rfc1_far_reg != {`SL_T_LONG_W{1'b0}};
  wire                    far_xs = load_xs_far_reg != {`SL_T_LONG_W{1'b0}};

  // Command decode of this cycle
  wire                    row_act = s_row_valid && (s_row_cmd == `SL_CMD_ACT);
  wire                    row_pre = s_row_valid && (s_row_cmd == `SL_CMD_PRE);
  wire                    row_ref = s_row_valid && (s_row_cmd == `SL_CMD_REF);
  wire                    row_rfm = s_row_valid && (s_row_cmd == `SL_CMD_RFM);
  wire                    row_sre = s_row_valid && (s_row_cmd == `SL_CMD_SRE);
  wire                    row_srx = s_row_valid && (s_row_cmd == `SL_CMD_SRX);
  wire                    row_refresh = row_ref || row_rfm;
  wire                    col_rd = s_col_valid && (s_col_cmd == `SL_CMD_RD);
  wire                    col_wr = s_col_valid && (s_col_cmd == `SL_CMD_WR);
  wire                    col_any = col_rd || col_wr;

  // Command of the previous cycle, taken in by the counters now
  reg                     last_act_reg;
  reg                     last_pre_reg;
  reg                     last_ref_reg;
  reg                     last_rfm_reg;
  reg                     last_sre_reg;
  reg                     last_srx_reg;
  reg                     last_ab_reg;
  reg  [  `SL_RANK_W-1:0] last_row_rank_reg;
  reg  [    `SL_BG_W-1:0] last_row_bg_reg;
  reg  [    `SL_BA_W-1:0] last_row_ba_reg;
  reg                     last_rd_reg;
  reg                     last_wr_reg;
  reg  [  `SL_RANK_W-1:0] last_col_rank_reg;
  reg  [    `SL_BG_W-1:0] last_col_bg_reg;
  reg  [    `SL_BA_W-1:0] last_col_ba_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_act_reg      <= 1'b0;
      last_pre_reg      <= 1'b0;
      last_ref_reg      <= 1'b0;
      last_rfm_reg      <= 1'b0;
      last_sre_reg      <= 1'b0;
      last_srx_reg      <= 1'b0;
      last_ab_reg       <= 1'b0;
      last_row_rank_reg <= {`SL_RANK_W{1'b0}};
      last_row_bg_reg   <= {`SL_BG_W{1'b0}};
      last_row_ba_reg   <= {`SL_BA_W{1'b0}};
      last_rd_reg       <= 1'b0;
      last_wr_reg       <= 1'b0;
      last_col_rank_reg <= {`SL_RANK_W{1'b0}};
      last_col_bg_reg   <= {`SL_BG_W{1'b0}};
      last_col_ba_reg   <= {`SL_BA_W{1'b0}};
    end else begin
      last_act_reg      <= row_act;
      last_pre_reg      <= row_pre;
      last_ref_reg      <= row_ref;
      last_rfm_reg      <= row_rfm;
      last_sre_reg      <= row_sre;
      last_srx_reg      <= row_srx;
      last_ab_reg       <= s_row_ab;
      last_row_rank_reg <= s_row_rank;
      last_row_bg_reg   <= s_row_bg;
      last_row_ba_reg   <= s_row_ba;
      last_rd_reg       <= col_rd;
      last_wr_reg       <= col_wr;
      last_col_rank_reg <= s_col_rank;
      last_col_bg_reg   <= s_col_bg;
      last_col_ba_reg   <= s_col_ba;
    end
  end

  wire                     last_refresh = last_ref_reg || last_rfm_reg;
  wire                     last_col = last_rd_reg || last_wr_reg;

  // One-hot selects of this cycle's command, shared by every bank
  wire [`SL_NUM_RANKS-1:0] row_rank_hot;
  wire [`SL_NUM_RANKS-1:0] col_rank_hot;
  wire [       NUM_BG-1:0] row_bg_hot;
  wire [       NUM_BG-1:0] col_bg_hot;
  wire [       NUM_BA-1:0] row_ba_hot;
  wire [       NUM_BA-1:0] col_ba_hot;

  genvar r;
  genvar k;
  generate
    for (r = 0; r < `SL_NUM_RANKS; r = r + 1) begin : g_rank_hot
      assign row_rank_hot[r] = s_row_rank == r;
      assign col_rank_hot[r] = s_col_rank == r;
    end
    for (k = 0; k < NUM_BG; k = k + 1) begin : g_bg_hot
      assign row_bg_hot[k] = s_row_bg == k;
      assign col_bg_hot[k] = s_col_bg == k;
    end
    for (k = 0; k < NUM_BA; k = k + 1) begin : g_ba_hot
      assign row_ba_hot[k] = s_row_ba == k;
      assign col_ba_hot[k] = s_col_ba == k;
    end
  endgenerate

  // Rank state
  wire [`SL_NUM_RANKS-1:0] rank_free;
  wire [`SL_NUM_RANKS-1:0] rank_near;
  wire [`SL_NUM_RANKS-1:0] rank_count_free;
  wire [`SL_NUM_RANKS-1:0] rank_sr_next;
  wire [`SL_NUM_RANKS-1:0] faw_free;
  reg  [`SL_NUM_RANKS-1:0] sr_reg;

  generate
    for (r = 0; r < `SL_NUM_RANKS; r = r + 1) begin : g_rank
      wire rank_hit = row_rank_hot[r];
      wire last_hit = last_row_rank_reg == r;
      wire                    block_now = rank_hit &&
          ((row_refresh && s_row_ab && block_rfc1) || (row_srx && block_xs));
      wire block_load = last_hit && ((last_refresh && last_ab_reg) || last_srx_reg);
      wire [`SL_T_LONG_W-1:0] block_value = last_srx_reg ? load_xs : load_rfc1;
      wire [NUM_FAW-1:0] faw_slot_free;
      reg [1:0] faw_ptr_reg;
      reg [1:0] faw_last_reg;
      wire faw_act = row_act && rank_hit;
      wire faw_last = last_act_reg && last_hit;

      sl_bank_cnt #(
          .W(`SL_T_LONG_W)
      ) u_block (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (block_load),
          .load_value(block_value),
          .free_next (rank_count_free[r])
      );

      // Four-activate window, the slot at the pointer holds the fourth-last ACT.
      // An ACT of this cycle moves the window on by one slot, and the slot it
      // takes is not read again until three more ACTs.
      for (k = 0; k < NUM_FAW; k = k + 1) begin : g_faw
        sl_bank_cnt #(
            .W(`SL_T_W)
        ) u_faw (
            .clk       (clk),
            .rst_n     (rst_n),
            .load      (faw_last && (faw_last_reg == k)),
            .load_value(load_faw),
            .free_next (faw_slot_free[k])
        );
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          faw_ptr_reg  <= 2'd0;
          faw_last_reg <= 2'd0;
        end else begin
          faw_last_reg <= faw_ptr_reg;
          if (faw_act) faw_ptr_reg <= faw_ptr_reg + 2'd1;
        end
      end

      assign faw_free[r] = faw_act ? faw_slot_free[faw_ptr_reg+2'd1] : faw_slot_free[faw_ptr_reg];

      // Self-refresh
      assign rank_sr_next[r] = (sr_reg[r] || (row_sre && rank_hit)) && !(row_srx && rank_hit);

      always @(posedge clk) begin
        if (!rst_n) begin
          sr_reg[r] <= 1'b0;
        end else begin
          sr_reg[r] <= rank_sr_next[r];
        end
      end

      assign rank_free[r] = rank_count_free[r] && !block_now && !rank_sr_next[r];

      // Refresh and self-refresh exit blocks, measured against the rank switch
      wire near_count_free;
      wire far_now = rank_hit && ((row_refresh && s_row_ab && far_rfc1) || (row_srx && far_xs));

      sl_bank_cnt #(
          .W(`SL_T_LONG_W)
      ) u_block_near (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (block_load),
          .load_value(last_srx_reg ? load_xs_far_reg : load_rfc1_far_reg),
          .free_next (near_count_free)
      );

      assign rank_near[r] = near_count_free && !far_now && !rank_sr_next[r];
    end
  endgenerate

  // Same-bank refresh groups {rank, ba}
  wire [`SL_NUM_SB-1:0] group_free;
  wire [`SL_NUM_SB-1:0] group_rank_free;
  wire [`SL_NUM_SB-1:0] group_count_free;
  wire [`SL_NUM_SB-1:0] group_near;

  genvar g;
  generate
    for (g = 0; g < `SL_NUM_SB; g = g + 1) begin : g_group
      wire [`SL_RANK_W+`SL_BA_W-1:0] group_id = g;
      wire group_hit = row_rank_hot[group_id[`SL_BA_W]] && row_ba_hot[group_id[`SL_BA_W-1:0]];
      wire last_hit = (last_row_rank_reg == group_id[`SL_BA_W]) &&
          (last_row_ba_reg == group_id[`SL_BA_W-1:0]);
      wire block_now = group_hit && !s_row_ab &&
          ((row_ref && block_rfcsb) || (row_rfm && block_rfmsb));

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_block (
          .clk(clk),
          .rst_n(rst_n),
          .load(last_refresh && !last_ab_reg && last_hit),
          .load_value(last_ref_reg ? load_rfcsb : load_rfmsb),
          .free_next(group_count_free[g])
      );

      assign group_free[g] = group_count_free[g] && !block_now;
      assign group_rank_free[g] = group_free[g] && rank_free[group_id[`SL_BA_W]];

      wire near_count_free;
      wire far_now = group_hit && !s_row_ab && ((row_ref && far_rfcsb) || (row_rfm && far_rfmsb));

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_block_near (
          .clk(clk),
          .rst_n(rst_n),
          .load(last_refresh && !last_ab_reg && last_hit),
          .load_value(last_ref_reg ? load_rfcsb_far_reg : load_rfmsb_far_reg),
          .free_next(near_count_free)
      );

      assign group_near[g] = near_count_free && !far_now;
    end
  endgenerate

  // Rank and bank-group spacing {rank, bg}
  wire [NUM_BG_ALL-1:0] act_bg_free;
  wire [NUM_BG_ALL-1:0] rd_bg_free;
  wire [NUM_BG_ALL-1:0] wr_bg_free;
  wire [NUM_BG_ALL-1:0] rd_bg_near;

  genvar j;
  generate
    for (j = 0; j < NUM_BG_ALL; j = j + 1) begin : g_bg
      wire [`SL_RANK_W+`SL_BG_W-1:0] bg_id = j;
      wire row_rank_hit = row_rank_hot[bg_id[`SL_BG_W]];
      wire row_bg_hit = row_bg_hot[bg_id[`SL_BG_W-1:0]];
      wire col_rank_hit = col_rank_hot[bg_id[`SL_BG_W]];
      wire col_bg_hit = col_bg_hot[bg_id[`SL_BG_W-1:0]];
      wire last_row_rank_hit = last_row_rank_reg == bg_id[`SL_BG_W];
      wire last_row_bg_hit = last_row_bg_reg == bg_id[`SL_BG_W-1:0];
      wire last_col_rank_hit = last_col_rank_reg == bg_id[`SL_BG_W];
      wire last_col_bg_hit = last_col_bg_reg == bg_id[`SL_BG_W-1:0];
      wire act_count_free;
      wire rd_count_free;
      wire wr_count_free;
      reg rd_block;
      reg wr_block;
      reg [`SL_T_W-1:0] rd_value;
      reg [`SL_T_W-1:0] wr_value;

      // Blocks of this cycle's column command
      always @(*) begin
        if (!col_rank_hit) begin
          rd_block = block_rtr;
          wr_block = col_rd ? block_rtw_rank : block_rtr;
        end else if (col_rd) begin
          rd_block = col_bg_hit ? block_ccd_l : block_ccd_s;
          wr_block = block_rtw;
        end else begin
          rd_block = col_bg_hit ? block_wtr_l : block_wtr_s;
          wr_block = col_bg_hit ? block_ccd_l_wr : block_ccd_s;
        end
      end

      // Loads of the previous cycle's column command
      always @(*) begin
        if (!last_col_rank_hit) begin
          rd_value = load_rtr;
          wr_value = last_rd_reg ? load_rtw_rank : load_rtr;
        end else if (last_rd_reg) begin
          rd_value = last_col_bg_hit ? load_ccd_l : load_ccd_s;
          wr_value = load_rtw;
        end else begin
          rd_value = last_col_bg_hit ? load_wtr_l : load_wtr_s;
          wr_value = last_col_bg_hit ? load_ccd_l_wr : load_ccd_s;
        end
      end

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_act (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (last_act_reg && last_row_rank_hit),
          .load_value(last_row_bg_hit ? load_rrd_l : load_rrd_s),
          .free_next (act_count_free)
      );

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_rd (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (last_col),
          .load_value(rd_value),
          .free_next (rd_count_free)
      );

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_wr (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (last_col),
          .load_value(wr_value),
          .free_next (wr_count_free)
      );

      // The rank terms are taken in here so that they fan out to eight groups
      // rather than to every bank of the rank
      assign act_bg_free[j] = act_count_free &&
          !(row_act && row_rank_hit && (row_bg_hit ? block_rrd_l : block_rrd_s)) &&
          faw_free[bg_id[`SL_BG_W]] && rank_free[bg_id[`SL_BG_W]];
      assign rd_bg_free[j] = rd_count_free && !(col_any && rd_block) && rank_free[bg_id[`SL_BG_W]];
      assign wr_bg_free[j] = wr_count_free && !(col_any && wr_block) && rank_free[bg_id[`SL_BG_W]];

      // RD spacing after the rank's own column commands, against the rank switch
      wire near_count_free;
      wire far_now = col_rank_hit &&
          (col_rd ? (col_bg_hit ? far_ccd_l : far_ccd_s) : (col_bg_hit ? far_wtr_l : far_wtr_s));
      wire [`SL_T_W-1:0] far_value = last_rd_reg ?
          (last_col_bg_hit ? load_ccd_l_far_reg : load_ccd_s_far_reg) :
          (last_col_bg_hit ? load_wtr_l_far_reg : load_wtr_s_far_reg);

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_rd_near (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (last_col && last_col_rank_hit),
          .load_value(far_value),
          .free_next (near_count_free)
      );

      assign rd_bg_near[j] = near_count_free && !(col_any && far_now) && rank_near[bg_id[`SL_BG_W]];
    end
  endgenerate

  // Per bank {rank, bg, ba}
  reg  [`SL_NUM_BANKS-1:0] open_reg;
  wire [`SL_NUM_BANKS-1:0] act_free_next;
  wire [`SL_NUM_BANKS-1:0] rcd_free_next;
  wire [`SL_NUM_BANKS-1:0] rcd_near_next;
  wire [`SL_NUM_BANKS-1:0] pre_free_next;
  wire [`SL_NUM_BANKS-1:0] ready_base;
  wire [`SL_NUM_BANKS-1:0] act_hot_next;

  genvar b;
  generate
    for (b = 0; b < `SL_NUM_BANKS; b = b + 1) begin : g_bank
      wire [`SL_BANK_W-1:0] bank_id = b;
      wire rank_id = bank_id[`SL_BANK_RANK];
      wire [`SL_RANK_W+`SL_BA_W-1:0] group_index = {bank_id[`SL_BANK_RANK], bank_id[`SL_BANK_BA]};
      wire row_rank_hit = row_rank_hot[rank_id];
      wire row_bank_hit = row_rank_hit && row_bg_hot[bank_id[`SL_BANK_BG]] &&
          row_ba_hot[bank_id[`SL_BANK_BA]];
      wire col_bank_hit = col_rank_hot[rank_id] && col_bg_hot[bank_id[`SL_BANK_BG]] &&
          col_ba_hot[bank_id[`SL_BANK_BA]];
      wire act_hit = row_act && row_bank_hit;
      wire pre_hit = row_pre && (row_bank_hit || (row_rank_hit && s_row_ab));
      wire last_row_rank_hit = last_row_rank_reg == rank_id;
      wire last_row_bank_hit = last_row_rank_hit && (last_row_bg_reg == bank_id[`SL_BANK_BG]) &&
          (last_row_ba_reg == bank_id[`SL_BANK_BA]);
      wire last_col_bank_hit = (last_col_rank_reg == rank_id) &&
          (last_col_bg_reg == bank_id[`SL_BANK_BG]) && (last_col_ba_reg == bank_id[`SL_BANK_BA]);
      wire last_act = last_act_reg && last_row_bank_hit;
      wire last_pre = last_pre_reg && (last_row_bank_hit || (last_row_rank_hit && last_ab_reg));
      wire act_count_free;
      wire rcd_count_free;
      wire pre_count_free;
      wire closed_count_free;
      wire act_free;
      wire rcd_free;
      wire pre_free;

      // Earliest ACT: tRC after ACT, tRP after PRE
      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_act (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (last_act || last_pre),
          .load_value(last_act ? load_rc : load_rp),
          .free_next (act_count_free)
      );

      // Earliest RD and WR after ACT
      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_rcd (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (last_act),
          .load_value(load_rcd),
          .free_next (rcd_count_free)
      );

      // Earliest PRE: tRAS after ACT, tRTP after RD, tWR after WR
      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_pre (
          .clk(clk),
          .rst_n(rst_n),
          .load(last_act || (last_col && last_col_bank_hit)),
          .load_value(last_act ? load_ras : (last_rd_reg ? load_rtp : load_wr)),
          .free_next(pre_count_free)
      );

      // Closed for tRP, for refresh and self-refresh entry
      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_closed (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (last_pre),
          .load_value(load_rp),
          .free_next (closed_count_free)
      );

      assign act_free = act_count_free && !((act_hit && block_rc) || (pre_hit && block_rp));
      assign rcd_free = rcd_count_free && !(act_hit && block_rcd);
      assign pre_free = pre_count_free && !((act_hit && block_ras) ||
          (col_bank_hit && ((col_rd && block_rtp) || (col_wr && block_wr))));

      assign act_free_next[b] = act_free;
      assign rcd_free_next[b] = rcd_free;

      // tRCD against the rank switch
      wire rcd_near_count_free;

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_rcd_near (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (last_act),
          .load_value(load_rcd_far_reg),
          .free_next (rcd_near_count_free)
      );

      assign rcd_near_next[b] = rcd_near_count_free && !(act_hit && far_rcd);
      assign pre_free_next[b] = pre_free;

      // Ready for a refresh once closed, up to the previous cycle's commands
      assign ready_base[b] = closed_count_free && group_count_free[group_index];

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg[b] <= 1'b0;
        end else begin
          open_reg[b] <= (open_reg[b] || act_hit) && !pre_hit;
        end
      end

      assign act_hot_next[b] = act_hit;
    end
  endgenerate

  // Refresh legality. A bank is idle when it is closed, tRP has passed and no
  // same-bank refresh blocks it. The idle summaries over a rank and over a group
  // are worked out from registers and registered, and the row command, taken
  // from its own register a cycle later, only picks the summary that holds after
  // it: an ACT leaves its bank open, a PRE idles its bank if tRP is short
  // enough, and a refresh or SRX blocks its banks.
  wire [`SL_NUM_BANKS-1:0] idle_base = ready_base & ~open_reg;
  reg  [   `SL_NUM_SB-1:0] group_ref_ok_now;
  reg  [`SL_NUM_RANKS-1:0] rank_ref_ok_now;

  generate
    for (r = 0; r < `SL_NUM_RANKS; r = r + 1) begin : g_rank_ref
      wire [BANKS_PER_RANK-1:0] open = open_reg[r*BANKS_PER_RANK+:BANKS_PER_RANK];
      wire all_idle = &idle_base[r*BANKS_PER_RANK+:BANKS_PER_RANK];
      wire all_ready = &ready_base[r*BANKS_PER_RANK+:BANKS_PER_RANK];
      wire base_free = rank_count_free[r] && !sr_reg[r];
      reg [`SL_BG_W+`SL_BA_W-1:0] sole;
      reg [BANKS_PER_RANK-1:0] sole_hot;
      reg sr_was_reg;
      reg idle_reg;
      reg ready_reg;
      reg count_idle_reg;
      reg none_open_reg;
      reg one_open_reg;
      reg [`SL_BG_W+`SL_BA_W-1:0] sole_reg;
      integer n;

      // A single PRE idles the rank only if its bank is the one open bank
      always @(*) begin
        sole = {(`SL_BG_W + `SL_BA_W) {1'b0}};
        for (n = 0; n < BANKS_PER_RANK; n = n + 1) begin
          if (open[n]) sole = sole | n[`SL_BG_W+`SL_BA_W-1:0];
        end
        sole_hot = {BANKS_PER_RANK{1'b0}};
        sole_hot[sole] = 1'b1;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          sr_was_reg     <= 1'b0;
          idle_reg       <= 1'b0;
          ready_reg      <= 1'b0;
          count_idle_reg <= 1'b0;
          none_open_reg  <= 1'b0;
          one_open_reg   <= 1'b0;
          sole_reg       <= {(`SL_BG_W + `SL_BA_W) {1'b0}};
        end else begin
          sr_was_reg     <= sr_reg[r];
          idle_reg       <= base_free && all_idle;
          ready_reg      <= base_free && all_ready;
          count_idle_reg <= rank_count_free[r] && all_idle;
          none_open_reg  <= ~|open;
          one_open_reg   <= open == sole_hot;
          sole_reg       <= sole;
        end
      end

      wire last_hit = last_row_rank_reg == r;
      wire pre_sole = (last_row_bg_reg == sole_reg[`SL_BG_W+`SL_BA_W-1:`SL_BA_W]) &&
          (last_row_ba_reg == sole_reg[`SL_BA_W-1:0]);

      // While a rank is in self-refresh, its rank_ref_ok means SRX is allowed
      always @(*) begin
        rank_ref_ok_now[r] = sr_was_reg || idle_reg;
        if (last_hit) begin
          if (last_act_reg) begin
            rank_ref_ok_now[r] = sr_was_reg;
          end else if (last_pre_reg) begin
            rank_ref_ok_now[r] = sr_was_reg || (ready_reg && !block_rp &&
                (last_ab_reg || none_open_reg || (one_open_reg && pre_sole)));
          end else if (last_refresh && last_ab_reg) begin
            rank_ref_ok_now[r] = sr_was_reg || (idle_reg && !block_rfc1);
          end else if (last_ref_reg) begin
            rank_ref_ok_now[r] = sr_was_reg || (idle_reg && !block_rfcsb);
          end else if (last_rfm_reg) begin
            rank_ref_ok_now[r] = sr_was_reg || (idle_reg && !block_rfmsb);
          end else if (last_sre_reg) begin
            rank_ref_ok_now[r] = 1'b1;
          end else if (last_srx_reg) begin
            rank_ref_ok_now[r] = count_idle_reg && !block_xs;
          end
        end
      end
    end

    for (g = 0; g < `SL_NUM_SB; g = g + 1) begin : g_group_ref
      wire [`SL_RANK_W+`SL_BA_W-1:0] group_id = g;
      wire rank_id = group_id[`SL_BA_W];
      wire base_free = rank_count_free[rank_id] && !sr_reg[rank_id];
      reg [NUM_BG-1:0] open;
      reg [NUM_BG-1:0] idle;
      reg [NUM_BG-1:0] ready;
      reg [`SL_BG_W-1:0] sole;
      reg [NUM_BG-1:0] sole_hot;
      reg [`SL_BANK_W-1:0] bank_index;
      reg idle_reg;
      reg ready_reg;
      reg count_idle_reg;
      reg none_open_reg;
      reg one_open_reg;
      reg [`SL_BG_W-1:0] sole_reg;
      integer n;

      always @(*) begin
        sole = {`SL_BG_W{1'b0}};
        for (n = 0; n < NUM_BG; n = n + 1) begin
          bank_index = {rank_id, n[`SL_BG_W-1:0], group_id[`SL_BA_W-1:0]};
          open[n] = open_reg[bank_index];
          idle[n] = idle_base[bank_index];
          ready[n] = ready_base[bank_index];
          if (open[n]) sole = sole | n[`SL_BG_W-1:0];
        end
        sole_hot = {NUM_BG{1'b0}};
        sole_hot[sole] = 1'b1;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          idle_reg       <= 1'b0;
          ready_reg      <= 1'b0;
          count_idle_reg <= 1'b0;
          none_open_reg  <= 1'b0;
          one_open_reg   <= 1'b0;
          sole_reg       <= {`SL_BG_W{1'b0}};
        end else begin
          idle_reg       <= base_free && (&idle);
          ready_reg      <= base_free && (&ready);
          count_idle_reg <= rank_count_free[rank_id] && (&idle);
          none_open_reg  <= ~|open;
          one_open_reg   <= open == sole_hot;
          sole_reg       <= sole;
        end
      end

      wire last_hit = last_row_rank_reg == rank_id;
      wire last_group_hit = last_row_ba_reg == group_id[`SL_BA_W-1:0];
      wire pre_sole = last_row_bg_reg == sole_reg;

      always @(*) begin
        group_ref_ok_now[g] = idle_reg;
        if (last_hit) begin
          if (last_act_reg) begin
            group_ref_ok_now[g] = idle_reg && !last_group_hit;
          end else if (last_pre_reg && (last_ab_reg || last_group_hit)) begin
            group_ref_ok_now[g] = ready_reg && !block_rp &&
                (last_ab_reg || none_open_reg || (one_open_reg && pre_sole));
          end else if (last_refresh && last_ab_reg) begin
            group_ref_ok_now[g] = idle_reg && !block_rfc1;
          end else if (last_ref_reg && last_group_hit) begin
            group_ref_ok_now[g] = idle_reg && !block_rfcsb;
          end else if (last_rfm_reg && last_group_hit) begin
            group_ref_ok_now[g] = idle_reg && !block_rfmsb;
          end else if (last_sre_reg) begin
            group_ref_ok_now[g] = 1'b0;
          end else if (last_srx_reg) begin
            group_ref_ok_now[g] = count_idle_reg && !block_xs;
          end
        end
      end
    end
  endgenerate

  // Legality factors of the next cycle, by bank, bank group and refresh group
  reg [`SL_NUM_BANKS-1:0] act_free_reg;
  reg [`SL_NUM_BANKS-1:0] rcd_free_reg;
  reg [`SL_NUM_BANKS-1:0] pre_free_reg;
  reg [   NUM_BG_ALL-1:0] act_bg_free_reg;
  reg [   NUM_BG_ALL-1:0] rd_bg_free_reg;
  reg [   NUM_BG_ALL-1:0] wr_bg_free_reg;
  reg [   `SL_NUM_SB-1:0] group_free_reg;
  reg [   `SL_NUM_SB-1:0] group_rank_free_reg;
  reg [`SL_NUM_BANKS-1:0] rcd_near_reg;
  reg [   NUM_BG_ALL-1:0] rd_bg_near_reg;
  reg [   `SL_NUM_SB-1:0] group_near_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      act_free_reg        <= {`SL_NUM_BANKS{1'b0}};
      rcd_free_reg        <= {`SL_NUM_BANKS{1'b0}};
      pre_free_reg        <= {`SL_NUM_BANKS{1'b0}};
      act_bg_free_reg     <= {NUM_BG_ALL{1'b0}};
      rd_bg_free_reg      <= {NUM_BG_ALL{1'b0}};
      wr_bg_free_reg      <= {NUM_BG_ALL{1'b0}};
      group_free_reg      <= {`SL_NUM_SB{1'b0}};
      group_rank_free_reg <= {`SL_NUM_SB{1'b0}};
      rcd_near_reg        <= {`SL_NUM_BANKS{1'b0}};
      rd_bg_near_reg      <= {NUM_BG_ALL{1'b0}};
      group_near_reg      <= {`SL_NUM_SB{1'b0}};
    end else begin
      act_free_reg        <= act_free_next;
      rcd_free_reg        <= rcd_free_next;
      pre_free_reg        <= pre_free_next;
      act_bg_free_reg     <= act_bg_free;
      rd_bg_free_reg      <= rd_bg_free;
      wr_bg_free_reg      <= wr_bg_free;
      group_free_reg      <= group_free;
      group_rank_free_reg <= group_rank_free;
      rcd_near_reg        <= rcd_near_next;
      rd_bg_near_reg      <= rd_bg_near;
      group_near_reg      <= group_near;
    end
  end

  generate
    for (b = 0; b < `SL_NUM_BANKS; b = b + 1) begin : g_bank_ok
      wire [`SL_BANK_W-1:0] bank_id = b;
      wire [`SL_RANK_W+`SL_BG_W-1:0] bg_index = bank_id[`SL_BANK_RANK:2];
      wire [`SL_RANK_W+`SL_BA_W-1:0] group_index = {bank_id[`SL_BANK_RANK], bank_id[`SL_BANK_BA]};

      assign bank_act_ok[b] = act_free_reg[b] && act_bg_free_reg[bg_index] &&
          group_free_reg[group_index];
      assign bank_rd_ok[b] = rcd_free_reg[b] && rd_bg_free_reg[bg_index] &&
          group_free_reg[group_index];
      assign bank_wr_ok[b] = rcd_free_reg[b] && wr_bg_free_reg[bg_index] &&
          group_free_reg[group_index];
      assign bank_pre_ok[b] = pre_free_reg[b] && group_rank_free_reg[group_index];
      assign bank_rd_near[b] = rcd_near_reg[b] && rd_bg_near_reg[bg_index] &&
          group_near_reg[group_index];
    end
  endgenerate

  assign group_ref_ok = group_ref_ok_now;
  assign rank_ref_ok  = rank_ref_ok_now;

  // Activate counters
  // The bank select of an ACT is decoded in its own cycle and registered, and
  // every bank increments its own counter a cycle later. This keeps the bank
  // decode and the 32-bit carry out of one cycle, and an ACT is still counted
  // in time for a read two cycles after it.
  reg     [`SL_NUM_BANKS-1:0] act_hot_reg;
  reg     [    `SL_CNT_W-1:0] act_count_reg[0:`SL_NUM_BANKS-1];
  reg     [    `SL_CNT_W-1:0] cnt_act_reg;
  integer                     c;

  always @(posedge clk) begin
    if (!rst_n) begin
      act_hot_reg <= {`SL_NUM_BANKS{1'b0}};
      for (c = 0; c < `SL_NUM_BANKS; c = c + 1) begin
        act_count_reg[c] <= {`SL_CNT_W{1'b0}};
      end
      cnt_act_reg <= {`SL_CNT_W{1'b0}};
    end else begin
      act_hot_reg <= act_hot_next;
      for (c = 0; c < `SL_NUM_BANKS; c = c + 1) begin
        if (act_hot_reg[c]) begin
          act_count_reg[c] <= act_count_reg[c] + 1'b1;
        end
      end
      cnt_act_reg <= act_count_reg[cnt_idx];
    end
  end

  assign cnt_act = cnt_act_reg;

endmodule
