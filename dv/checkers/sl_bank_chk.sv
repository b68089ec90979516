// Bank timing checker: commands on the issue bus are legal and well formed
//
// The vectors shown in cycle t hold for a command in cycle t + 1 and do not
// count the command of cycle t, which the scheduler's drop rules cover.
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

  // Command sets
  a_row_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid |-> (s_row_cmd inside {`SL_CMD_ACT, `SL_CMD_PRE, `SL_CMD_REF, `SL_CMD_RFM,
                                          `SL_CMD_SRE, `SL_CMD_SRX}));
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

endmodule
