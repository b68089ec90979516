// Bank timing checker: commands on the issue bus are legal, well formed and spaced
//
// The vectors shown in cycle t hold for a command in cycle t + 1 and do not
// count the command of cycle t, which the scheduler's drop rules cover. The
// spacing assertions keep their own shadow of every timing parameter, so they
// also catch a vector that allows a command too early.
`include "sl_defs.vh"

module sl_bank_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_row_valid,
    input logic [ `SL_DFI_CMD_W-1:0] s_row_cmd,
    input logic [    `SL_RANK_W-1:0] s_row_rank,
    input logic [      `SL_BG_W-1:0] s_row_bg,
    input logic [      `SL_BA_W-1:0] s_row_ba,
    input logic                      s_row_ab,
    input logic                      s_col_valid,
    input logic [ `SL_DFI_CMD_W-1:0] s_col_cmd,
    input logic [    `SL_RANK_W-1:0] s_col_rank,
    input logic [      `SL_BG_W-1:0] s_col_bg,
    input logic [      `SL_BA_W-1:0] s_col_ba,
    input logic [ `SL_NUM_BANKS-1:0] bank_act_ok,
    input logic [ `SL_NUM_BANKS-1:0] bank_rd_ok,
    input logic [ `SL_NUM_BANKS-1:0] bank_wr_ok,
    input logic [ `SL_NUM_BANKS-1:0] bank_pre_ok,
    input logic [    `SL_NUM_SB-1:0] group_ref_ok,
    input logic [ `SL_NUM_RANKS-1:0] rank_ref_ok,
    input logic [ `SL_NUM_BANKS-1:0] bank_rd_near,
    input logic [`SL_APB_DATA_W-1:0] cfg_tim0,
    input logic [`SL_APB_DATA_W-1:0] cfg_tim1,
    input logic [`SL_APB_DATA_W-1:0] cfg_tim2,
    input logic [`SL_APB_DATA_W-1:0] cfg_tim3,
    input logic [`SL_APB_DATA_W-1:0] cfg_tim4,
    input logic [`SL_APB_DATA_W-1:0] cfg_tim5
);

  localparam int BANKS_PER_RANK = `SL_NUM_BANKS / `SL_NUM_RANKS;

  logic [`SL_BANK_W-1:0] row_bank;
  logic [`SL_BANK_W-1:0] col_bank;
  logic [`SL_RANK_W+`SL_BA_W-1:0] row_group;
  logic row_bank_cmd;
  logic row_group_cmd;
  logic row_rank_cmd;

  assign row_bank = {s_row_rank, s_row_bg, s_row_ba};
  assign col_bank = {s_col_rank, s_col_bg, s_col_ba};
  assign row_group = {s_row_rank, s_row_ba};
  assign row_bank_cmd = (s_row_cmd == `SL_CMD_ACT) || ((s_row_cmd == `SL_CMD_PRE) && !s_row_ab);
  assign row_group_cmd = ((s_row_cmd == `SL_CMD_REF) || (s_row_cmd == `SL_CMD_RFM)) && !s_row_ab;
  assign row_rank_cmd = ((s_row_cmd == `SL_CMD_REF) || (s_row_cmd == `SL_CMD_RFM)) && s_row_ab ||
      (s_row_cmd == `SL_CMD_SRE) || (s_row_cmd == `SL_CMD_SRX);

  // Command sets. The MRW of a repair sequence loads no timer, because the
  // sequence's own waits space it.
  a_row_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid |-> (s_row_cmd inside {`SL_CMD_ACT, `SL_CMD_PRE, `SL_CMD_REF, `SL_CMD_RFM,
                                          `SL_CMD_SRE, `SL_CMD_SRX, `SL_CMD_MRW}));
  a_col_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_col_valid |-> (s_col_cmd inside {`SL_CMD_RD, `SL_CMD_WR}));

  // Previous cycle: its vectors and its commands, which those vectors do not count
  logic [`SL_NUM_BANKS-1:0] act_ok_q, rd_ok_q, wr_ok_q, pre_ok_q;
  logic [    `SL_NUM_SB-1:0] group_ok_q;
  logic [ `SL_NUM_RANKS-1:0] rank_ok_q;
  logic                      started_q;
  logic                      prev_row_q;
  logic                      prev_wide_q;
  logic                      prev_act_q;
  logic [    `SL_BANK_W-1:0] prev_row_bank_q;
  logic                      prev_col_q;
  logic [    `SL_BANK_W-1:0] prev_col_bank_q;
  logic [BANKS_PER_RANK-1:0] rank_pre_ok_q;
  logic                      row_wide;
  logic                      row_prev_clear;
  logic                      col_prev_clear;

  always_ff @(posedge clk) begin
    act_ok_q        <= bank_act_ok;
    rd_ok_q         <= bank_rd_ok;
    wr_ok_q         <= bank_wr_ok;
    pre_ok_q        <= bank_pre_ok;
    group_ok_q      <= group_ref_ok;
    rank_ok_q       <= rank_ref_ok;
    started_q       <= rst_n;
    prev_row_q      <= rst_n && s_row_valid;
    prev_wide_q     <= row_wide;
    prev_act_q      <= s_row_cmd == `SL_CMD_ACT;
    prev_row_bank_q <= row_bank;
    prev_col_q      <= rst_n && s_col_valid;
    prev_col_bank_q <= col_bank;
  end

  assign rank_pre_ok_q = pre_ok_q[s_row_rank*BANKS_PER_RANK+:BANKS_PER_RANK];
  assign row_wide = !row_bank_cmd;

  // Stage-2 drop rules of the scheduler: nothing on a bank (a rank, for a
  // rank-wide command) that saw a command in the previous cycle, no column
  // after a column and no ACT after an ACT to the same rank
  assign row_prev_clear =
      !(prev_row_q && ((prev_wide_q || row_wide) ?
                       prev_row_bank_q[`SL_BANK_RANK] == s_row_rank : prev_row_bank_q == row_bank)) &&
      !(prev_row_q && prev_act_q && (s_row_cmd == `SL_CMD_ACT) &&
        prev_row_bank_q[`SL_BANK_RANK] == s_row_rank) &&
      !(prev_col_q && (row_wide ? prev_col_bank_q[`SL_BANK_RANK] == s_row_rank :
                       prev_col_bank_q == row_bank));
  assign col_prev_clear = !prev_col_q &&
      !(prev_row_q && (prev_wide_q ? prev_row_bank_q[`SL_BANK_RANK] == s_col_rank :
                       prev_row_bank_q == col_bank));

  // Issued commands legal by the vectors of the cycle before
  a_act_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && s_row_valid && (s_row_cmd == `SL_CMD_ACT) |-> act_ok_q[row_bank]);
  a_pre_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && s_row_valid && (s_row_cmd == `SL_CMD_PRE) && !s_row_ab |-> pre_ok_q[row_bank]);
  a_preab_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && s_row_valid && (s_row_cmd == `SL_CMD_PRE) && s_row_ab |-> &rank_pre_ok_q);
  a_group_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && s_row_valid && row_group_cmd |-> group_ok_q[row_group]);
  a_rank_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && s_row_valid && row_rank_cmd |-> rank_ok_q[s_row_rank]);
  a_rd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && s_col_valid && (s_col_cmd == `SL_CMD_RD) |-> rd_ok_q[col_bank]);
  a_wr_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && s_col_valid && (s_col_cmd == `SL_CMD_WR) |-> wr_ok_q[col_bank]);
  a_not_started :
  assert property (@(posedge clk) disable iff (!rst_n) !started_q |-> !s_row_valid && !s_col_valid);

  // The command of the previous cycle is covered by the drop rules
  a_row_after_prev :
  assert property (@(posedge clk) disable iff (!rst_n) s_row_valid |-> row_prev_clear);
  a_col_after_prev :
  assert property (@(posedge clk) disable iff (!rst_n) s_col_valid |-> col_prev_clear);

  // Row and column command never meet on one bank in a cycle
  a_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid && s_col_valid && row_bank_cmd |-> (row_bank != col_bank));

  // Spacing shadow, one age per bank, bank group, refresh group and rank. An
  // age is the number of cycles since the last command of its kind, 1 for the
  // previous cycle, and saturates above every timing value.
  localparam int AGE_W = `SL_T_LONG_W;
  localparam logic [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam int BG_INDEX_W = `SL_RANK_W + `SL_BG_W;
  localparam int NUM_BG_INDEX = 1 << BG_INDEX_W;
  localparam int SB_INDEX_W = `SL_RANK_W + `SL_BA_W;
  localparam int FAW_ACTS = 4;

  // Distance met by cycle t + 1 + RTR, for an age seen in cycle t
  function automatic logic near(input logic [AGE_W-1:0] age, input logic [AGE_W-1:0] distance,
                                input logic [AGE_W-1:0] rtr);
    return {1'b0, distance} <= {1'b0, age} + {1'b0, rtr} + 1'b1;
  endfunction

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age, input logic hit);
    if (hit) return 1;
    if (age != AGE_MAX) return age + 1'b1;
    return age;
  endfunction

  // Timing set
  logic [AGE_W-1:0] t_rcd, t_rp, t_ras, t_rc;
  logic [AGE_W-1:0] t_rrd_s, t_rrd_l, t_ccd_s, t_ccd_l;
  logic [AGE_W-1:0] t_ccd_l_wr, t_wtr_s, t_wtr_l, t_rtp;
  logic [AGE_W-1:0] t_wr, t_faw, t_rfcsb, t_rfmsb, t_rfc1, t_xs, t_rtr;

  assign t_rcd      = AGE_W'(cfg_tim0[`SL_TIM0_RCD]);
  assign t_rp       = AGE_W'(cfg_tim0[`SL_TIM0_RP]);
  assign t_ras      = AGE_W'(cfg_tim0[`SL_TIM0_RAS]);
  assign t_rc       = AGE_W'(cfg_tim0[`SL_TIM0_RC]);
  assign t_rrd_s    = AGE_W'(cfg_tim1[`SL_TIM1_RRD_S]);
  assign t_rrd_l    = AGE_W'(cfg_tim1[`SL_TIM1_RRD_L]);
  assign t_ccd_s    = AGE_W'(cfg_tim1[`SL_TIM1_CCD_S]);
  assign t_ccd_l    = AGE_W'(cfg_tim1[`SL_TIM1_CCD_L]);
  assign t_ccd_l_wr = AGE_W'(cfg_tim2[`SL_TIM2_CCD_L_WR]);
  assign t_wtr_s    = AGE_W'(cfg_tim2[`SL_TIM2_WTR_S]);
  assign t_wtr_l    = AGE_W'(cfg_tim2[`SL_TIM2_WTR_L]);
  assign t_rtp      = AGE_W'(cfg_tim2[`SL_TIM2_RTP]);
  assign t_wr       = AGE_W'(cfg_tim3[`SL_TIM3_WR]);
  assign t_faw      = AGE_W'(cfg_tim3[`SL_TIM3_FAW]);
  assign t_rfcsb    = AGE_W'(cfg_tim4[`SL_TIM4_RFCSB]);
  assign t_rfmsb    = AGE_W'(cfg_tim4[`SL_TIM4_RFMSB]);
  assign t_rfc1     = AGE_W'(cfg_tim5[`SL_TIM5_RFC1]);
  assign t_xs       = AGE_W'(cfg_tim5[`SL_TIM5_XS]);
  assign t_rtr      = AGE_W'(cfg_tim3[`SL_TIM3_RTR]);

  // No two column commands are adjacent, so a rank switch costs at least two
  logic [AGE_W-1:0] t_switch;
  assign t_switch = (t_rtr > AGE_W'(2)) ? t_rtr : AGE_W'(2);

  // Commands of this cycle
  logic issue_act, issue_pre, issue_refab, issue_refsb, issue_rfmsb;
  logic issue_sre, issue_srx, issue_rd, issue_wr;

  assign issue_act = s_row_valid && (s_row_cmd == `SL_CMD_ACT);
  assign issue_pre = s_row_valid && (s_row_cmd == `SL_CMD_PRE);
  assign issue_refab = s_row_valid && ((s_row_cmd == `SL_CMD_REF) || (s_row_cmd == `SL_CMD_RFM)) &&
      s_row_ab;
  assign issue_refsb = s_row_valid && (s_row_cmd == `SL_CMD_REF) && !s_row_ab;
  assign issue_rfmsb = s_row_valid && (s_row_cmd == `SL_CMD_RFM) && !s_row_ab;
  assign issue_sre = s_row_valid && (s_row_cmd == `SL_CMD_SRE);
  assign issue_srx = s_row_valid && (s_row_cmd == `SL_CMD_SRX);
  assign issue_rd = s_col_valid && (s_col_cmd == `SL_CMD_RD);
  assign issue_wr = s_col_valid && (s_col_cmd == `SL_CMD_WR);

  // Per rank: refresh, self-refresh exit and the last four ACTs
  logic [AGE_W-1:0] age_refab[`SL_NUM_RANKS];
  logic [AGE_W-1:0] age_srx[`SL_NUM_RANKS];
  logic [AGE_W-1:0] age_faw[`SL_NUM_RANKS][FAW_ACTS];
  logic in_self_refresh[`SL_NUM_RANKS];

  for (genvar rank = 0; rank < `SL_NUM_RANKS; rank++) begin : g_rank
    logic rank_hit;

    assign rank_hit = s_row_rank == `SL_RANK_W'(rank);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age_refab[rank] <= AGE_MAX;
        age_srx[rank]   <= AGE_MAX;
        for (int slot = 0; slot < FAW_ACTS; slot++) age_faw[rank][slot] <= AGE_MAX;
        in_self_refresh[rank] <= 1'b0;
      end else begin
        age_refab[rank] <= older(age_refab[rank], issue_refab && rank_hit);
        age_srx[rank] <= older(age_srx[rank], issue_srx && rank_hit);
        age_faw[rank][0] <= older(age_faw[rank][0], issue_act && rank_hit);
        for (int slot = 1; slot < FAW_ACTS; slot++) begin
          age_faw[rank][slot] <=
              older((issue_act && rank_hit) ? age_faw[rank][slot-1] : age_faw[rank][slot], 1'b0);
        end
        if (issue_sre && rank_hit) in_self_refresh[rank] <= 1'b1;
        else if (issue_srx && rank_hit) in_self_refresh[rank] <= 1'b0;
      end
    end
  end

  // Per refresh group (rank and bank address): REFsb and RFMsb
  logic [AGE_W-1:0] age_refsb[`SL_NUM_SB];
  logic [AGE_W-1:0] age_rfmsb[`SL_NUM_SB];

  for (genvar group = 0; group < `SL_NUM_SB; group++) begin : g_group
    logic group_hit;

    assign group_hit = row_group == SB_INDEX_W'(group);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age_refsb[group] <= AGE_MAX;
        age_rfmsb[group] <= AGE_MAX;
      end else begin
        age_refsb[group] <= older(age_refsb[group], issue_refsb && group_hit);
        age_rfmsb[group] <= older(age_rfmsb[group], issue_rfmsb && group_hit);
      end
    end
  end

  // Per bank group: ACT, RD and WR to this group and to the other groups of its rank
  logic [AGE_W-1:0] age_act_l[NUM_BG_INDEX];
  logic [AGE_W-1:0] age_act_s[NUM_BG_INDEX];
  logic [AGE_W-1:0] age_rd_l [NUM_BG_INDEX];
  logic [AGE_W-1:0] age_rd_s [NUM_BG_INDEX];
  logic [AGE_W-1:0] age_wr_l [NUM_BG_INDEX];
  logic [AGE_W-1:0] age_wr_s [NUM_BG_INDEX];

  for (genvar bg = 0; bg < NUM_BG_INDEX; bg++) begin : g_bg
    localparam logic [BG_INDEX_W-1:0] ID = BG_INDEX_W'(bg);
    localparam logic [`SL_RANK_W-1:0] RANK = ID[BG_INDEX_W-1-:`SL_RANK_W];
    localparam logic [`SL_BG_W-1:0] GROUP = ID[`SL_BG_W-1:0];
    logic row_rank_hit, row_bg_hit, col_rank_hit, col_bg_hit;

    assign row_rank_hit = s_row_rank == RANK;
    assign row_bg_hit   = s_row_bg == GROUP;
    assign col_rank_hit = s_col_rank == RANK;
    assign col_bg_hit   = s_col_bg == GROUP;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age_act_l[bg] <= AGE_MAX;
        age_act_s[bg] <= AGE_MAX;
        age_rd_l[bg]  <= AGE_MAX;
        age_rd_s[bg]  <= AGE_MAX;
        age_wr_l[bg]  <= AGE_MAX;
        age_wr_s[bg]  <= AGE_MAX;
      end else begin
        age_act_l[bg] <= older(age_act_l[bg], issue_act && row_rank_hit && row_bg_hit);
        age_act_s[bg] <= older(age_act_s[bg], issue_act && row_rank_hit && !row_bg_hit);
        age_rd_l[bg]  <= older(age_rd_l[bg], issue_rd && col_rank_hit && col_bg_hit);
        age_rd_s[bg]  <= older(age_rd_s[bg], issue_rd && col_rank_hit && !col_bg_hit);
        age_wr_l[bg]  <= older(age_wr_l[bg], issue_wr && col_rank_hit && col_bg_hit);
        age_wr_s[bg]  <= older(age_wr_s[bg], issue_wr && col_rank_hit && !col_bg_hit);
      end
    end
  end

  // Per bank: ages, commands of this cycle and the spacings they meet. A PRE
  // or REF to the whole rank, and a REFsb or RFMsb to the bank's refresh
  // group, count as a command to the bank.
  logic [AGE_W-1:0] age_act[`SL_NUM_BANKS];
  logic [AGE_W-1:0] age_pre[`SL_NUM_BANKS];
  logic [AGE_W-1:0] age_rd [`SL_NUM_BANKS];
  logic [AGE_W-1:0] age_wr [`SL_NUM_BANKS];
  logic [`SL_NUM_BANKS-1:0] act_hit, rd_hit, wr_hit, pre_hit, ref_hit, any_hit;
  logic [`SL_NUM_BANKS-1:0] met_rc, met_rp, met_rrd_l, met_rrd_s, met_faw;
  logic [`SL_NUM_BANKS-1:0] met_rcd, met_ccd_l, met_ccd_s, met_wtr_l, met_wtr_s;
  logic [`SL_NUM_BANKS-1:0] met_ccd_l_wr, met_ccd_s_wr;
  logic [`SL_NUM_BANKS-1:0] met_ras, met_rtp, met_wr;
  logic [`SL_NUM_BANKS-1:0] met_rfc1, met_xs, met_rfcsb, met_rfmsb, awake;
  logic [`SL_NUM_BANKS-1:0] rd_near;

  for (genvar bank = 0; bank < `SL_NUM_BANKS; bank++) begin : g_bank
    localparam logic [`SL_BANK_W-1:0] ID = `SL_BANK_W'(bank);
    localparam logic [`SL_RANK_W-1:0] RANK = ID[`SL_BANK_RANK];
    localparam logic [BG_INDEX_W-1:0] BG_INDEX = {ID[`SL_BANK_RANK], ID[`SL_BANK_BG]};
    localparam logic [SB_INDEX_W-1:0] SB_INDEX = {ID[`SL_BANK_RANK], ID[`SL_BANK_BA]};
    logic row_rank_hit;

    assign row_rank_hit = s_row_rank == RANK;
    assign act_hit[bank] = issue_act && (row_bank == ID);
    assign pre_hit[bank] = issue_pre && (s_row_ab ? row_rank_hit : row_bank == ID);
    assign ref_hit[bank] = issue_refab && row_rank_hit ||
        (issue_refsb || issue_rfmsb) && (row_group == SB_INDEX);
    assign rd_hit[bank] = issue_rd && (col_bank == ID);
    assign wr_hit[bank] = issue_wr && (col_bank == ID);
    assign any_hit[bank] = act_hit[bank] || rd_hit[bank] || wr_hit[bank] || pre_hit[bank];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age_act[bank] <= AGE_MAX;
        age_pre[bank] <= AGE_MAX;
        age_rd[bank]  <= AGE_MAX;
        age_wr[bank]  <= AGE_MAX;
      end else begin
        age_act[bank] <= older(age_act[bank], act_hit[bank]);
        age_pre[bank] <= older(age_pre[bank], pre_hit[bank]);
        age_rd[bank]  <= older(age_rd[bank], rd_hit[bank]);
        age_wr[bank]  <= older(age_wr[bank], wr_hit[bank]);
      end
    end

    assign met_rc[bank] = age_act[bank] >= t_rc;
    assign met_rp[bank] = age_pre[bank] >= t_rp;
    assign met_rrd_l[bank] = age_act_l[BG_INDEX] >= t_rrd_l;
    assign met_rrd_s[bank] = age_act_s[BG_INDEX] >= t_rrd_s;
    assign met_faw[bank] = age_faw[RANK][FAW_ACTS-1] >= t_faw;
    assign met_rcd[bank] = age_act[bank] >= t_rcd;
    assign met_ccd_l[bank] = age_rd_l[BG_INDEX] >= t_ccd_l;
    assign met_ccd_s[bank] = age_rd_s[BG_INDEX] >= t_ccd_s;
    assign met_wtr_l[bank] = age_wr_l[BG_INDEX] >= t_wtr_l;
    assign met_wtr_s[bank] = age_wr_s[BG_INDEX] >= t_wtr_s;
    assign met_ccd_l_wr[bank] = age_wr_l[BG_INDEX] >= t_ccd_l_wr;
    assign met_ccd_s_wr[bank] = age_wr_s[BG_INDEX] >= t_ccd_s;
    assign met_ras[bank] = age_act[bank] >= t_ras;
    assign met_rtp[bank] = age_rd[bank] >= t_rtp;
    assign met_wr[bank] = age_wr[bank] >= t_wr;
    assign met_rfc1[bank] = age_refab[RANK] >= t_rfc1;
    assign met_xs[bank] = age_srx[RANK] >= t_xs;
    assign met_rfcsb[bank] = age_refsb[SB_INDEX] >= t_rfcsb;
    assign met_rfmsb[bank] = age_rfmsb[SB_INDEX] >= t_rfmsb;
    assign awake[bank] = !in_self_refresh[RANK];

    // The own rank's RD timing of the bank ends by cycle t + 1 + RTR, the
    // last cycle that a column command to another rank in cycle t + 2 holds
    logic [8:0] near_terms;

    assign near_terms[0] = near(age_act[bank], t_rcd, t_switch);
    assign near_terms[1] = near(age_rd_l[BG_INDEX], t_ccd_l, t_switch);
    assign near_terms[2] = near(age_rd_s[BG_INDEX], t_ccd_s, t_switch);
    assign near_terms[3] = near(age_wr_l[BG_INDEX], t_wtr_l, t_switch);
    assign near_terms[4] = near(age_wr_s[BG_INDEX], t_wtr_s, t_switch);
    assign near_terms[5] = near(age_refab[RANK], t_rfc1, t_switch);
    assign near_terms[6] = near(age_srx[RANK], t_xs, t_switch);
    assign near_terms[7] = near(age_refsb[SB_INDEX], t_rfcsb, t_switch);
    assign near_terms[8] = near(age_rfmsb[SB_INDEX], t_rfmsb, t_switch);
    assign rd_near[bank] = awake[bank] && &near_terms;
  end

  a_rd_near :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> bank_rd_near == rd_near)
  else $error("RD near vector %h, expected %h", bank_rd_near, rd_near);

  // Spacings of ACT
  a_act_after_act :
  assert property (@(posedge clk) disable iff (!rst_n) (act_hit & ~met_rc) == '0);
  a_act_after_pre :
  assert property (@(posedge clk) disable iff (!rst_n) (act_hit & ~met_rp) == '0);
  a_act_after_act_l :
  assert property (@(posedge clk) disable iff (!rst_n) (act_hit & ~met_rrd_l) == '0);
  a_act_after_act_s :
  assert property (@(posedge clk) disable iff (!rst_n) (act_hit & ~met_rrd_s) == '0);
  a_act_faw :
  assert property (@(posedge clk) disable iff (!rst_n) (act_hit & ~met_faw) == '0);

  // Spacings of RD and WR
  a_rd_after_act :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_hit & ~met_rcd) == '0);
  a_rd_after_rd_l :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_hit & ~met_ccd_l) == '0);
  a_rd_after_rd_s :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_hit & ~met_ccd_s) == '0);
  a_rd_after_wr_l :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_hit & ~met_wtr_l) == '0);
  a_rd_after_wr_s :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_hit & ~met_wtr_s) == '0);
  a_wr_after_act :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_hit & ~met_rcd) == '0);
  a_wr_after_wr_l :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_hit & ~met_ccd_l_wr) == '0);
  a_wr_after_wr_s :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_hit & ~met_ccd_s_wr) == '0);

  // Spacings of PRE and refresh
  a_pre_after_act :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_hit & ~met_ras) == '0);
  a_pre_after_rd :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_hit & ~met_rtp) == '0);
  a_pre_after_wr :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_hit & ~met_wr) == '0);
  a_ref_after_pre :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_hit & ~met_rp) == '0);

  // Refresh, self-refresh exit and self-refresh block every command of their banks
  a_cmd_after_refab :
  assert property (@(posedge clk) disable iff (!rst_n) ((any_hit | ref_hit) & ~met_rfc1) == '0);
  a_cmd_after_srx :
  assert property (@(posedge clk) disable iff (!rst_n) ((any_hit | ref_hit) & ~met_xs) == '0);
  a_cmd_after_refsb :
  assert property (@(posedge clk) disable iff (!rst_n) ((any_hit | ref_hit) & ~met_rfcsb) == '0);
  a_cmd_after_rfmsb :
  assert property (@(posedge clk) disable iff (!rst_n) ((any_hit | ref_hit) & ~met_rfmsb) == '0);
  a_cmd_in_self_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) (any_hit & ~awake) == '0);

endmodule
