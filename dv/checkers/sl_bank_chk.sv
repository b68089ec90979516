// Bank timing checker: commands on the issue bus are legal and well formed
`include "sl_defs.vh"

module sl_bank_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_row_valid,
    input logic [`SL_DFI_CMD_W-1:0] s_row_cmd,
    input logic [   `SL_RANK_W-1:0] s_row_rank,
    input logic [     `SL_BG_W-1:0] s_row_bg,
    input logic [     `SL_BA_W-1:0] s_row_ba,
    input logic                     s_row_ab,
    input logic                     s_col_valid,
    input logic [`SL_DFI_CMD_W-1:0] s_col_cmd,
    input logic [   `SL_RANK_W-1:0] s_col_rank,
    input logic [     `SL_BG_W-1:0] s_col_bg,
    input logic [     `SL_BA_W-1:0] s_col_ba,
    input logic [`SL_NUM_BANKS-1:0] bank_act_ok,
    input logic [`SL_NUM_BANKS-1:0] bank_rd_ok,
    input logic [`SL_NUM_BANKS-1:0] bank_wr_ok,
    input logic [`SL_NUM_BANKS-1:0] bank_pre_ok,
    input logic [   `SL_NUM_SB-1:0] group_ref_ok,
    input logic [`SL_NUM_RANKS-1:0] rank_ref_ok
);

  localparam int BANKS_PER_RANK = `SL_NUM_BANKS / `SL_NUM_RANKS;

  logic [`SL_BANK_W-1:0] row_bank;
  logic [`SL_BANK_W-1:0] col_bank;
  logic [`SL_RANK_W+`SL_BA_W-1:0] row_group;
  logic [BANKS_PER_RANK-1:0] rank_pre_ok;
  logic row_bank_cmd;
  logic row_group_cmd;
  logic row_rank_cmd;

  assign row_bank = {s_row_rank, s_row_bg, s_row_ba};
  assign col_bank = {s_col_rank, s_col_bg, s_col_ba};
  assign row_group = {s_row_rank, s_row_ba};
  assign rank_pre_ok = bank_pre_ok[s_row_rank*BANKS_PER_RANK+:BANKS_PER_RANK];
  assign row_bank_cmd = (s_row_cmd == `SL_CMD_ACT) || ((s_row_cmd == `SL_CMD_PRE) && !s_row_ab);
  assign row_group_cmd = ((s_row_cmd == `SL_CMD_REF) || (s_row_cmd == `SL_CMD_RFM)) && !s_row_ab;
  assign row_rank_cmd = ((s_row_cmd == `SL_CMD_REF) || (s_row_cmd == `SL_CMD_RFM)) && s_row_ab ||
      (s_row_cmd == `SL_CMD_SRE) || (s_row_cmd == `SL_CMD_SRX);

  // Command sets
  a_row_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid |-> (s_row_cmd inside {`SL_CMD_ACT, `SL_CMD_PRE, `SL_CMD_REF, `SL_CMD_RFM,
                                          `SL_CMD_SRE, `SL_CMD_SRX}));
  a_col_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_col_valid |-> (s_col_cmd inside {`SL_CMD_RD, `SL_CMD_WR}));

  // Issued commands legal
  a_act_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid && (s_row_cmd == `SL_CMD_ACT) |-> bank_act_ok[row_bank]);
  a_pre_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid && (s_row_cmd == `SL_CMD_PRE) && !s_row_ab |-> bank_pre_ok[row_bank]);
  a_preab_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid && (s_row_cmd == `SL_CMD_PRE) && s_row_ab |-> &rank_pre_ok);
  a_group_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid && row_group_cmd |-> group_ref_ok[row_group]);
  a_rank_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid && row_rank_cmd |-> rank_ref_ok[s_row_rank]);
  a_rd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_col_valid && (s_col_cmd == `SL_CMD_RD) |-> bank_rd_ok[col_bank]);
  a_wr_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_col_valid && (s_col_cmd == `SL_CMD_WR) |-> bank_wr_ok[col_bank]);

  // Row and column command never meet on one bank in a cycle
  a_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid && s_col_valid && row_bank_cmd |-> (row_bank != col_bank));

endmodule
