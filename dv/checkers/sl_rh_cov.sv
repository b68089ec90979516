// Functional coverage of row-hammer control

`include "sl_defs.vh"

module sl_rh_cov (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 m_rfm_done,
    input logic                 m_rfm_force,
    input logic                 m_vr_done,
    input logic [          1:0] vr_state,
    input logic [`SL_ROW_W-1:0] aggressor,
    input logic [`SL_ROW_W-1:0] row_top
);

  int sc = -1;
  initial begin
    string path;
    path = $sformatf("%m");
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 4) == "g_sc[") sc = path[i+5] - "0";
    end
  end

  // States of the victim refresh walk
  localparam logic [1:0] VR_LOAD = 2'd1;
  localparam logic [1:0] VR_LOW = 2'd2;
  localparam logic [1:0] VR_HIGH = 2'd3;

  typedef enum int {
    RFMSB_AT_IMT,
    RFMSB_AT_MMT,
    VICTIM_ROW_BELOW,
    VICTIM_ROW_ABOVE,
    AGGRESSOR_FIRST_ROW,
    AGGRESSOR_LAST_ROW
  } rh_event_e;

  covergroup cg_rh with function sample (rh_event_e event_kind, int subchannel);
    cp_event: coverpoint event_kind {
      bins rfmsb_at_imt = {RFMSB_AT_IMT};
      bins rfmsb_at_mmt = {RFMSB_AT_MMT};
      bins victim_row_below = {VICTIM_ROW_BELOW};
      bins victim_row_above = {VICTIM_ROW_ABOVE};
      bins aggressor_first_row = {AGGRESSOR_FIRST_ROW};
      bins aggressor_last_row = {AGGRESSOR_LAST_ROW};
    }
    cp_sc: coverpoint subchannel {bins sc0 = {0}; bins sc1 = {1};}
    x_event_sc: cross cp_event, cp_sc;
  endgroup

  cg_rh rh_cg = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_rfm_done) rh_cg.sample(m_rfm_force ? RFMSB_AT_MMT : RFMSB_AT_IMT, sc);
      if (m_vr_done && vr_state == VR_LOW) rh_cg.sample(VICTIM_ROW_BELOW, sc);
      if (m_vr_done && vr_state == VR_HIGH) rh_cg.sample(VICTIM_ROW_ABOVE, sc);
      if (vr_state == VR_LOAD && aggressor == '0) rh_cg.sample(AGGRESSOR_FIRST_ROW, sc);
      if (vr_state == VR_LOAD && aggressor == row_top) rh_cg.sample(AGGRESSOR_LAST_ROW, sc);
    end
  end

endmodule

bind sl_rh sl_rh_cov u_rh_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .m_rfm_done (m_rfm_done),
    .m_rfm_force(m_rfm_force),
    .m_vr_done  (m_vr_done),
    .vr_state   (u_vr.state_reg),
    .aggressor  (u_vr.aggressor),
    .row_top    (row_top_reg)
);
