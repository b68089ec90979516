// Bound checks of the return crossbar

`include "sl_defs.vh"

module sl_rtn_xbar_chk (
    input wire                             clk,
    input wire                             rst_n,
    input wire [           `SL_NUM_SC-1:0] s_rtn_valid,
    input wire [           `SL_NUM_SC-1:0] s_rtn_ready,
    input wire [`SL_NUM_SC*`SL_PORT_W-1:0] s_rtn_port,
    input wire [        `SL_NUM_PORTS-1:0] m_rtn_valid
);

  wire [`SL_PORT_W-1:0] port0 = s_rtn_port[0+:`SL_PORT_W];
  wire [`SL_PORT_W-1:0] port1 = s_rtn_port[`SL_PORT_W+:`SL_PORT_W];
  wire                  clash = &s_rtn_valid && (port0 == port1);

  // No ready or valid in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> s_rtn_ready == '0 && m_rtn_valid == '0);

  // Only lines for a real port reach the crossbar
  a_port0_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_rtn_valid[0] |-> port0 < `SL_NUM_PORTS);
  a_port1_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_rtn_valid[1] |-> port1 < `SL_NUM_PORTS);

  // One line per port per cycle: at most one of two clashing lines is taken
  a_one_per_port :
  assert property (@(posedge clk) disable iff (!rst_n) clash |-> !(&s_rtn_ready));

  // Without a clash nothing waits
  a_no_needless_stall :
  assert property (@(posedge clk) disable iff (!rst_n) !clash |-> &s_rtn_ready);

  // Clashes alternate
  a_alternate :
  assert property (@(posedge clk) disable iff (!rst_n) clash ##1 clash |-> s_rtn_ready != $past(
      s_rtn_ready
  ));

  // A taken line reaches its port one cycle later
  genvar sc;
  generate
    for (sc = 0; sc < `SL_NUM_SC; sc = sc + 1) begin : g_sc
      a_delivered :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_rtn_valid[sc] && s_rtn_ready[sc] |=> m_rtn_valid[$past(
          s_rtn_port[sc*`SL_PORT_W+:`SL_PORT_W]
      )]);
    end
  endgenerate

endmodule
