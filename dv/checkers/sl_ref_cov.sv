// Functional coverage of refresh

`include "sl_defs.vh"

module sl_ref_cov (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            m_ref_done,
    input logic        [`SL_DFI_CMD_W-1:0] m_ref_cmd,
    input logic                            m_ref_ab,
    input logic        [   `SL_RANK_W-1:0] m_ref_rank,
    input logic                            m_ref_force,
    input logic                            sb_mode,
    input logic                            frame_edge,
    input logic        [`SL_NUM_RANKS-1:0] at_cap,
    input logic signed [  `SL_DEBIT_W-1:0] debit0,
    input logic signed [  `SL_DEBIT_W-1:0] debit1
);

  int sc = -1;
  initial begin
    string path;
    path = $sformatf("%m");
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 4) == "g_sc[") sc = path[i+5] - "0";
    end
  end

  typedef enum int {
    FORCED_REFAB_AT_CAP,
    FORCED_REFSB_AT_CAP,
    REFSB_AHEAD_OF_RFM,
    WINDOW_REFAB,
    PULLED_IN_REFAB,
    POSTPONED_REFSB,
    POSTPONED_REFAB,
    CAP_AT_FRAME_START
  } ref_event_e;

  covergroup cg_ref with function sample (ref_event_e event_kind, int subchannel);
    cp_event: coverpoint event_kind {
      bins forced_refab_at_cap = {FORCED_REFAB_AT_CAP};
      bins forced_refsb_at_cap = {FORCED_REFSB_AT_CAP};
      bins refsb_ahead_of_rfm = {REFSB_AHEAD_OF_RFM};
      bins window_refab = {WINDOW_REFAB};
      bins pulled_in_refab = {PULLED_IN_REFAB};
      bins postponed_refsb = {POSTPONED_REFSB};
      bins postponed_refab = {POSTPONED_REFAB};
      bins cap_at_frame_start = {CAP_AT_FRAME_START};
    }
    cp_sc: coverpoint subchannel {bins sc0 = {0}; bins sc1 = {1};}
    x_event_sc: cross cp_event, cp_sc;
  endgroup

  cg_ref ref_cg = new;

  wire signed [`SL_DEBIT_W-1:0] debit = m_ref_rank[0] ? debit1 : debit0;
  wire capped = at_cap[m_ref_rank[0]];

  always @(posedge clk) begin
    if (rst_n && frame_edge && |at_cap) ref_cg.sample(CAP_AT_FRAME_START, sc);
    if (rst_n && m_ref_done && m_ref_cmd == `SL_CMD_REF) begin
      if (m_ref_force && capped) begin
        ref_cg.sample(m_ref_ab ? FORCED_REFAB_AT_CAP : FORCED_REFSB_AT_CAP, sc);
      end else if (m_ref_force) begin
        ref_cg.sample(REFSB_AHEAD_OF_RFM, sc);
      end else begin
        if (m_ref_ab && sb_mode) ref_cg.sample(WINDOW_REFAB, sc);
        if (m_ref_ab && sb_mode && debit < 1) ref_cg.sample(PULLED_IN_REFAB, sc);
        if (debit >= 2) ref_cg.sample(m_ref_ab ? POSTPONED_REFAB : POSTPONED_REFSB, sc);
      end
    end
  end

endmodule

bind sl_ref sl_ref_cov u_ref_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .m_ref_done (m_ref_done),
    .m_ref_cmd  (m_ref_cmd),
    .m_ref_ab   (m_ref_ab),
    .m_ref_rank (m_ref_rank),
    .m_ref_force(m_ref_force),
    .sb_mode    (sb_mode),
    .frame_edge (frame_edge),
    .at_cap     (at_cap),
    .debit0     (debit_reg[0]),
    .debit1     (debit_reg[1])
);
