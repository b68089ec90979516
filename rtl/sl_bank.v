// Bank timing: legality of the next cycle for every bank, group and rank
//
// Every timing constraint is a down-counter that an issued command loads with
// the larger of its current value and the new distance. Per bank we keep the
// earliest ACT, RD/WR (tRCD), PRE and refresh (closed for tRP) counters, per
// rank and bank group the tRRD and column spacings, and per rank the tFAW ring,
// the refresh and self-refresh blocks. The legality vectors are registered.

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

    // Legality for the next cycle, registered
    output wire [`SL_NUM_BANKS-1:0] bank_act_ok,
    output wire [`SL_NUM_BANKS-1:0] bank_rd_ok,
    output wire [`SL_NUM_BANKS-1:0] bank_wr_ok,
    output wire [`SL_NUM_BANKS-1:0] bank_pre_ok,
    output wire [   `SL_NUM_SB-1:0] group_ref_ok,
    output wire [`SL_NUM_RANKS-1:0] rank_ref_ok,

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
  localparam NUM_FAW = 4;
  localparam BANKS_PER_RANK = `SL_NUM_BANKS / `SL_NUM_RANKS;

  // A distance D is loaded as D-1 because the counter is first seen one cycle later
  function [`SL_T_W-1:0] less1;
    input [`SL_T_W-1:0] distance;
    begin
      less1 = (distance == {`SL_T_W{1'b0}}) ? {`SL_T_W{1'b0}} : distance - 1'b1;
    end
  endfunction

  function [`SL_T_LONG_W-1:0] less1_long;
    input [`SL_T_LONG_W-1:0] distance;
    begin
      less1_long = (distance == {`SL_T_LONG_W{1'b0}}) ? {`SL_T_LONG_W{1'b0}} : distance - 1'b1;
    end
  endfunction

  // Load values
  wire [      `SL_T_W-1:0] load_rcd = less1(cfg_tim0[`SL_TIM0_RCD]);
  wire [      `SL_T_W-1:0] load_rp = less1(cfg_tim0[`SL_TIM0_RP]);
  wire [      `SL_T_W-1:0] load_ras = less1(cfg_tim0[`SL_TIM0_RAS]);
  wire [      `SL_T_W-1:0] load_rc = less1(cfg_tim0[`SL_TIM0_RC]);
  wire [      `SL_T_W-1:0] load_rrd_s = less1(cfg_tim1[`SL_TIM1_RRD_S]);
  wire [      `SL_T_W-1:0] load_rrd_l = less1(cfg_tim1[`SL_TIM1_RRD_L]);
  wire [      `SL_T_W-1:0] load_ccd_s = less1(cfg_tim1[`SL_TIM1_CCD_S]);
  wire [      `SL_T_W-1:0] load_ccd_l = less1(cfg_tim1[`SL_TIM1_CCD_L]);
  wire [      `SL_T_W-1:0] load_ccd_l_wr = less1(cfg_tim2[`SL_TIM2_CCD_L_WR]);
  wire [      `SL_T_W-1:0] load_wtr_s = less1(cfg_tim2[`SL_TIM2_WTR_S]);
  wire [      `SL_T_W-1:0] load_wtr_l = less1(cfg_tim2[`SL_TIM2_WTR_L]);
  wire [      `SL_T_W-1:0] load_rtp = less1(cfg_tim2[`SL_TIM2_RTP]);
  wire [      `SL_T_W-1:0] load_wr = less1(cfg_tim3[`SL_TIM3_WR]);
  wire [      `SL_T_W-1:0] load_faw = less1(cfg_tim3[`SL_TIM3_FAW]);
  wire [      `SL_T_W-1:0] load_rtw = less1(cfg_tim3[`SL_TIM3_RTW]);
  wire [      `SL_T_W-1:0] load_rtr = less1(cfg_tim3[`SL_TIM3_RTR]);
  wire [      `SL_T_W-1:0] load_rfcsb = less1(cfg_tim4[`SL_TIM4_RFCSB]);
  wire [      `SL_T_W-1:0] load_rfmsb = less1(cfg_tim4[`SL_TIM4_RFMSB]);
  wire [ `SL_T_LONG_W-1:0] load_rfc1 = less1_long(cfg_tim5[`SL_TIM5_RFC1]);
  wire [ `SL_T_LONG_W-1:0] load_xs = less1_long(cfg_tim5[`SL_TIM5_XS]);
  wire [      `SL_T_W-1:0] load_rtw_rank = (load_rtw > load_rtr) ? load_rtw : load_rtr;

  // Command decode
  wire                     row_act = s_row_valid && (s_row_cmd == `SL_CMD_ACT);
  wire                     row_pre = s_row_valid && (s_row_cmd == `SL_CMD_PRE);
  wire                     row_ref = s_row_valid && (s_row_cmd == `SL_CMD_REF);
  wire                     row_rfm = s_row_valid && (s_row_cmd == `SL_CMD_RFM);
  wire                     row_sre = s_row_valid && (s_row_cmd == `SL_CMD_SRE);
  wire                     row_srx = s_row_valid && (s_row_cmd == `SL_CMD_SRX);
  wire                     row_refresh = row_ref || row_rfm;
  wire                     col_rd = s_col_valid && (s_col_cmd == `SL_CMD_RD);
  wire                     col_wr = s_col_valid && (s_col_cmd == `SL_CMD_WR);
  wire                     col_any = col_rd || col_wr;

  // Rank state
  wire [`SL_NUM_RANKS-1:0] rank_free;
  wire [`SL_NUM_RANKS-1:0] rank_block_free;
  wire [`SL_NUM_RANKS-1:0] rank_sr_next;
  wire [`SL_NUM_RANKS-1:0] faw_free;
  reg  [`SL_NUM_RANKS-1:0] sr_reg;

  genvar r;
  genvar k;
  generate
    for (r = 0; r < `SL_NUM_RANKS; r = r + 1) begin : g_rank
      wire                    rank_hit = (s_row_rank == r);
      wire                    block_load = rank_hit && ((row_refresh && s_row_ab) || row_srx);
      wire [`SL_T_LONG_W-1:0] block_value = row_srx ? load_xs : load_rfc1;
      wire [     NUM_FAW-1:0] faw_slot_free;
      reg  [             1:0] faw_ptr_reg;
      wire                    faw_act = row_act && rank_hit;

      sl_bank_cnt #(
          .W(`SL_T_LONG_W)
      ) u_block (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (block_load),
          .load_value(block_value),
          .free_next (rank_block_free[r])
      );

      // Four-activate window, the slot at the pointer holds the fourth-last ACT
      for (k = 0; k < NUM_FAW; k = k + 1) begin : g_faw
        sl_bank_cnt #(
            .W(`SL_T_W)
        ) u_faw (
            .clk       (clk),
            .rst_n     (rst_n),
            .load      (faw_act && (faw_ptr_reg == k)),
            .load_value(load_faw),
            .free_next (faw_slot_free[k])
        );
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          faw_ptr_reg <= 2'd0;
        end else if (faw_act) begin
          faw_ptr_reg <= faw_ptr_reg + 2'd1;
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

      assign rank_free[r] = rank_block_free[r] && !rank_sr_next[r];
    end
  endgenerate

  // Same-bank refresh groups {rank, ba}
  wire [`SL_NUM_SB-1:0] group_free;

  genvar g;
  generate
    for (g = 0; g < `SL_NUM_SB; g = g + 1) begin : g_group
      wire [`SL_RANK_W+`SL_BA_W-1:0] group_id = g;
      wire group_hit = (s_row_rank == group_id[`SL_BA_W]) && (s_row_ba == group_id[`SL_BA_W-1:0]);

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_block (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (row_refresh && !s_row_ab && group_hit),
          .load_value(row_ref ? load_rfcsb : load_rfmsb),
          .free_next (group_free[g])
      );
    end
  endgenerate

  // Rank and bank-group spacing {rank, bg}
  wire [NUM_BG_ALL-1:0] act_bg_free;
  wire [NUM_BG_ALL-1:0] rd_bg_free;
  wire [NUM_BG_ALL-1:0] wr_bg_free;

  genvar j;
  generate
    for (j = 0; j < NUM_BG_ALL; j = j + 1) begin : g_bg
      wire [`SL_RANK_W+`SL_BG_W-1:0] bg_id = j;
      wire row_rank_hit = (s_row_rank == bg_id[`SL_BG_W]);
      wire row_bg_hit = (s_row_bg == bg_id[`SL_BG_W-1:0]);
      wire col_rank_hit = (s_col_rank == bg_id[`SL_BG_W]);
      wire col_bg_hit = (s_col_bg == bg_id[`SL_BG_W-1:0]);
      reg [`SL_T_W-1:0] rd_value;
      reg [`SL_T_W-1:0] wr_value;

      always @(*) begin
        if (!col_rank_hit) begin
          rd_value = load_rtr;
          wr_value = col_rd ? load_rtw_rank : load_rtr;
        end else if (col_rd) begin
          rd_value = col_bg_hit ? load_ccd_l : load_ccd_s;
          wr_value = load_rtw;
        end else begin
          rd_value = col_bg_hit ? load_wtr_l : load_wtr_s;
          wr_value = col_bg_hit ? load_ccd_l_wr : load_ccd_s;
        end
      end

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_act (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (row_act && row_rank_hit),
          .load_value(row_bg_hit ? load_rrd_l : load_rrd_s),
          .free_next (act_bg_free[j])
      );

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_rd (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (col_any),
          .load_value(rd_value),
          .free_next (rd_bg_free[j])
      );

      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_wr (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (col_any),
          .load_value(wr_value),
          .free_next (wr_bg_free[j])
      );
    end
  endgenerate

  // Per bank {rank, bg, ba}
  reg  [`SL_NUM_BANKS-1:0] open_reg;
  reg  [`SL_NUM_BANKS-1:0] act_ok_reg;
  reg  [`SL_NUM_BANKS-1:0] rd_ok_reg;
  reg  [`SL_NUM_BANKS-1:0] wr_ok_reg;
  reg  [`SL_NUM_BANKS-1:0] pre_ok_reg;
  wire [`SL_NUM_BANKS-1:0] act_ok_next;
  wire [`SL_NUM_BANKS-1:0] rd_ok_next;
  wire [`SL_NUM_BANKS-1:0] wr_ok_next;
  wire [`SL_NUM_BANKS-1:0] pre_ok_next;
  wire [`SL_NUM_BANKS-1:0] idle_next;

  genvar b;
  generate
    for (b = 0; b < `SL_NUM_BANKS; b = b + 1) begin : g_bank
      wire [`SL_BANK_W-1:0] bank_id = b;
      wire rank_id = bank_id[`SL_BANK_RANK];
      wire [`SL_RANK_W+`SL_BG_W-1:0] bg_index = bank_id[`SL_BANK_RANK:2];
      wire [`SL_RANK_W+`SL_BA_W-1:0] group_index = {bank_id[`SL_BANK_RANK], bank_id[`SL_BANK_BA]};
      wire row_rank_hit = (s_row_rank == rank_id);
      wire row_bank_hit = row_rank_hit && (s_row_bg == bank_id[`SL_BANK_BG]) &&
          (s_row_ba == bank_id[`SL_BANK_BA]);
      wire col_bank_hit = (s_col_rank == rank_id) && (s_col_bg == bank_id[`SL_BANK_BG]) &&
          (s_col_ba == bank_id[`SL_BANK_BA]);
      wire act_hit = row_act && row_bank_hit;
      wire pre_hit = row_pre && (row_bank_hit || (row_rank_hit && s_row_ab));
      wire act_free;
      wire rcd_free;
      wire pre_free;
      wire closed_free;
      wire open_next = (open_reg[b] || act_hit) && !pre_hit;
      wire bank_free = rank_free[rank_id] && group_free[group_index];

      // Earliest ACT: tRC after ACT, tRP after PRE
      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_act (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (act_hit || pre_hit),
          .load_value(act_hit ? load_rc : load_rp),
          .free_next (act_free)
      );

      // Earliest RD and WR after ACT
      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_rcd (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (act_hit),
          .load_value(load_rcd),
          .free_next (rcd_free)
      );

      // Earliest PRE: tRAS after ACT, tRTP after RD, tWR after WR
      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_pre (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (act_hit || (col_any && col_bank_hit)),
          .load_value(act_hit ? load_ras : (col_rd ? load_rtp : load_wr)),
          .free_next (pre_free)
      );

      // Closed for tRP, for refresh and self-refresh entry
      sl_bank_cnt #(
          .W(`SL_T_W)
      ) u_closed (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (pre_hit),
          .load_value(load_rp),
          .free_next (closed_free)
      );

      assign act_ok_next[b] = act_free && act_bg_free[bg_index] && faw_free[rank_id] && bank_free;
      assign rd_ok_next[b]  = rcd_free && rd_bg_free[bg_index] && !col_any && bank_free;
      assign wr_ok_next[b]  = rcd_free && wr_bg_free[bg_index] && !col_any && bank_free;
      assign pre_ok_next[b] = pre_free && bank_free;
      assign idle_next[b]   = !open_next && closed_free && group_free[group_index];

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg[b] <= 1'b0;
        end else begin
          open_reg[b] <= open_next;
        end
      end
    end
  endgenerate

  // Refresh legality
  reg     [   `SL_NUM_SB-1:0] group_ref_ok_reg;
  reg     [`SL_NUM_RANKS-1:0] rank_ref_ok_reg;
  reg     [   `SL_NUM_SB-1:0] group_ref_ok_next;
  reg     [`SL_NUM_RANKS-1:0] rank_ref_ok_next;
  integer                     n;
  integer                     m;

  // While a rank is in self-refresh, its rank_ref_ok means SRX is allowed
  always @(*) begin
    for (n = 0; n < `SL_NUM_SB; n = n + 1) begin
      group_ref_ok_next[n] = rank_free[n>>`SL_BA_W];
      for (m = 0; m < NUM_BG; m = m + 1) begin
        group_ref_ok_next[n] = group_ref_ok_next[n] &&
            idle_next[((n >> `SL_BA_W) << (`SL_BG_W + `SL_BA_W)) | (m << `SL_BA_W) |
            (n & ((1 << `SL_BA_W) - 1))];
      end
    end
    for (n = 0; n < `SL_NUM_RANKS; n = n + 1) begin
      rank_ref_ok_next[n] = rank_free[n] && (&idle_next[n*BANKS_PER_RANK+:BANKS_PER_RANK]);
      if (rank_sr_next[n]) begin
        rank_ref_ok_next[n] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      act_ok_reg       <= {`SL_NUM_BANKS{1'b0}};
      rd_ok_reg        <= {`SL_NUM_BANKS{1'b0}};
      wr_ok_reg        <= {`SL_NUM_BANKS{1'b0}};
      pre_ok_reg       <= {`SL_NUM_BANKS{1'b0}};
      group_ref_ok_reg <= {`SL_NUM_SB{1'b0}};
      rank_ref_ok_reg  <= {`SL_NUM_RANKS{1'b0}};
    end else begin
      act_ok_reg       <= act_ok_next;
      rd_ok_reg        <= rd_ok_next;
      wr_ok_reg        <= wr_ok_next;
      pre_ok_reg       <= pre_ok_next;
      group_ref_ok_reg <= group_ref_ok_next;
      rank_ref_ok_reg  <= rank_ref_ok_next;
    end
  end

  assign bank_act_ok  = act_ok_reg;
  assign bank_rd_ok   = rd_ok_reg;
  assign bank_wr_ok   = wr_ok_reg;
  assign bank_pre_ok  = pre_ok_reg;
  assign group_ref_ok = group_ref_ok_reg;
  assign rank_ref_ok  = rank_ref_ok_reg;

  // Activate counters, one increment a cycle a register after the ACT
  reg                      count_valid_reg;
  reg     [`SL_BANK_W-1:0] count_bank_reg;
  reg     [ `SL_CNT_W-1:0] act_count_reg   [0:`SL_NUM_BANKS-1];
  reg     [ `SL_CNT_W-1:0] cnt_act_reg;
  integer                  c;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
      count_bank_reg  <= {`SL_BANK_W{1'b0}};
    end else begin
      count_valid_reg <= row_act;
      count_bank_reg  <= {s_row_rank, s_row_bg, s_row_ba};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < `SL_NUM_BANKS; c = c + 1) begin
        act_count_reg[c] <= {`SL_CNT_W{1'b0}};
      end
      cnt_act_reg <= {`SL_CNT_W{1'b0}};
    end else begin
      if (count_valid_reg) begin
        act_count_reg[count_bank_reg] <= act_count_reg[count_bank_reg] + 1'b1;
      end
      cnt_act_reg <= act_count_reg[cnt_idx];
    end
  end

  assign cnt_act = cnt_act_reg;

endmodule
