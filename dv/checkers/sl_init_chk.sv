// Initialization sequencer checker
`include "sl_defs.vh"

module sl_init_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ctrl_enable,
    input logic                     phy_ready,
    input logic                     init_start,
    input logic                     init_busy,
    input logic                     init_done,
    input logic                     m_init_valid,
    input logic [`SL_DFI_CMD_W-1:0] m_init_cmd
);

  // A unit test that drives refused starts on purpose turns the start check off
  bit bad_start_allowed;
  initial bad_start_allowed = $test$plusargs("sl_init_allow_bad_start");

  a_start_legal :
  assert property (@(posedge clk) disable iff (!rst_n || bad_start_allowed)
      init_start |-> phy_ready && !ctrl_enable && !init_busy);
  a_busy_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_busy && init_done));
  a_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_init_valid |-> init_busy && (m_init_cmd != `SL_CMD_NOP));
  a_enable_idle :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !ctrl_enable);

endmodule
