// Bound assertions of the subchannel scheduler
module sl_sched_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ctrl_enable,
    input logic                     m_row_valid,
    input logic [`SL_DFI_CMD_W-1:0] m_row_cmd,
    input logic [   `SL_RANK_W-1:0] m_row_rank,
    input logic [     `SL_BG_W-1:0] m_row_bg,
    input logic [     `SL_BA_W-1:0] m_row_ba,
    input logic                     m_row_ab,
    input logic                     m_col_valid,
    input logic [`SL_DFI_CMD_W-1:0] m_col_cmd,
    input logic [   `SL_RANK_W-1:0] m_col_rank,
    input logic [     `SL_BG_W-1:0] m_col_bg,
    input logic [     `SL_BA_W-1:0] m_col_ba,
    input logic [`SL_NUM_BANKS-1:0] bank_act_ok,
    input logic [`SL_NUM_BANKS-1:0] bank_rd_ok,
    input logic [`SL_NUM_BANKS-1:0] bank_wr_ok,
    input logic [`SL_NUM_BANKS-1:0] bank_pre_ok,
    input logic [   `SL_NUM_SB-1:0] group_ref_ok,
    input logic [`SL_NUM_RANKS-1:0] rank_ref_ok,
    input logic [ `SL_RQ_CNT_W-1:0] rq_count,
    input logic [ `SL_WQ_CNT_W-1:0] wq_count,
    input logic [ `SL_RQ_DEPTH-1:0] rq_valid,
    input logic [ `SL_RQ_DEPTH-1:0] rq_free_vec,
    input logic [ `SL_WQ_DEPTH-1:0] wq_valid,
    input logic                     rtn_overflow,
    input logic                     m_rtn_valid,
    input logic                     m_rtn_ready,
    input logic                     dec_rq,
    input logic                     rq_dec_expected,
    input logic                     dec_rmw,
    input logic                     wq_rmw_expected,
    input logic [ `SL_RQ_DEPTH-1:0] rq_retried,
    input logic [ `SL_WQ_DEPTH-1:0] wq_rmw_busy,
    input logic [ `SL_WQ_DEPTH-1:0] wq_open_hit,
    input logic                     moffer_valid,
    input logic [   `SL_BANK_W-1:0] moffer_bank,
    input logic                     moffer_wide
);

  wire [`SL_BANK_W-1:0] row_bank = {m_row_rank, m_row_bg, m_row_ba};
  wire [`SL_BANK_W-1:0] col_bank = {m_col_rank, m_col_bg, m_col_ba};
  wire row_bank_cmd = (m_row_cmd == `SL_CMD_ACT) || (m_row_cmd == `SL_CMD_PRE);

  // occupancy
  a_rq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count <= `SL_RQ_DEPTH);
  a_wq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= `SL_WQ_DEPTH);
  a_rq_count :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count == $countones(rq_valid));
  a_wq_count :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count == $countones(wq_valid));
  a_no_free_of_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_free_vec & ~rq_valid) == '0);

  // command slots
  a_row_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid |-> m_row_cmd inside {`SL_CMD_ACT, `SL_CMD_PRE, `SL_CMD_REF, `SL_CMD_RFM,
                                        `SL_CMD_SRE, `SL_CMD_SRX});
  a_col_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_col_valid |-> m_col_cmd inside {`SL_CMD_RD, `SL_CMD_WR});
  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl_enable |-> !m_row_valid && !m_col_valid);
  a_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && m_col_valid && row_bank_cmd |-> row_bank != col_bank);
  a_same_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && m_col_valid && !row_bank_cmd |-> m_row_rank != m_col_rank);
  a_col_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) m_col_valid |=> !m_col_valid);
  a_prev_row_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && row_bank_cmd ##1 m_row_valid && (m_row_cmd == `SL_CMD_ACT || m_row_cmd == `SL_CMD_PRE)
      |-> {m_row_rank, m_row_bg, m_row_ba} != $past(
      row_bank
  ));
  a_prev_col_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_col_valid ##1 m_row_valid && (m_row_cmd == `SL_CMD_ACT || m_row_cmd == `SL_CMD_PRE)
      |-> {m_row_rank, m_row_bg, m_row_ba} != $past(
      col_bank
  ));
  a_prev_row_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && row_bank_cmd ##1 m_col_valid |-> {m_col_rank, m_col_bg, m_col_ba} != $past(
      row_bank
  ));

  // legality: a command in cycle t was announced legal by the vectors of cycle t - 1
  logic [`SL_NUM_BANKS-1:0] act_ok_q, rd_ok_q, wr_ok_q, pre_ok_q;
  logic [   `SL_NUM_SB-1:0] group_ok_q;
  logic [`SL_NUM_RANKS-1:0] rank_ok_q;
  logic                     started_q;

  always_ff @(posedge clk) begin
    act_ok_q   <= bank_act_ok;
    rd_ok_q    <= bank_rd_ok;
    wr_ok_q    <= bank_wr_ok;
    pre_ok_q   <= bank_pre_ok;
    group_ok_q <= group_ref_ok;
    rank_ok_q  <= rank_ref_ok;
    started_q  <= rst_n;
  end

  a_act_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_row_valid && m_row_cmd == `SL_CMD_ACT |-> act_ok_q[row_bank]);
  a_pre_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_row_valid && m_row_cmd == `SL_CMD_PRE |-> pre_ok_q[row_bank]);
  a_rd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_col_valid && m_col_cmd == `SL_CMD_RD |-> rd_ok_q[col_bank]);
  a_wr_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_col_valid && m_col_cmd == `SL_CMD_WR |-> wr_ok_q[col_bank]);
  a_ref_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_row_valid && (m_row_cmd == `SL_CMD_REF || m_row_cmd == `SL_CMD_RFM) |->
      (m_row_ab ? rank_ok_q[m_row_rank] : group_ok_q[{m_row_rank, m_row_ba}]));

  // return path and decodes
  a_skid :
  assert property (@(posedge clk) disable iff (!rst_n) !rtn_overflow);
  a_rtn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_rtn_valid && !m_rtn_ready |=> m_rtn_valid);
  a_dec_rq :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rq |-> rq_dec_expected);
  a_dec_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rmw |-> wq_rmw_expected);

  // The write queue picks the source of a forward or coalesce by an OR of this vector
  a_open_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wq_open_hit));

  // Entry flags and the maintenance offer are cleared by reset
  a_reset_state :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> rq_retried == '0 && wq_rmw_busy == '0 && !moffer_valid && moffer_bank == '0 &&
      !moffer_wide);

endmodule
