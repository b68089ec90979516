// Bound checks of the address map

`include "sl_defs.vh"

module sl_amap_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      ctrl_enable,
    input wire                      s_req_valid,
    input wire                      s_req_ready,
    input wire                      m_req_valid,
    input wire                      m_req_ready,
    input wire                      m_req_write,
    input wire                      m_req_sc,
    input wire [    `SL_BANK_W-1:0] m_req_bank,
    input wire [     `SL_ROW_W-1:0] m_req_row,
    input wire [     `SL_COL_W-1:0] m_req_col,
    input wire [`SL_RTN_SLOT_W-1:0] m_req_slot,
    input wire [    `SL_MASK_W-1:0] m_req_mask,
    input wire [    `SL_LINE_W-1:0] m_req_data,
    input wire                      m_req_oor,
    input wire [`SL_REP_BANK_W-1:0] m_req_spare_idx,
    input wire [     `SL_ROW_W-1:0] m_req_spare_row
);

  // The unit testbench of the map drives out-of-range lines on purpose and
  // turns the range check off with +amap_oor_ok
  bit oor_ok;
  initial oor_ok = $test$plusargs("amap_oor_ok");

  // No ready or valid in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready && !m_req_valid);

  // Request held until taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && !m_req_ready |=> m_req_valid);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && !m_req_ready |=> $stable(
      {m_req_write, m_req_slot, m_req_mask, m_req_data}
  ));

  // The decoded fields may follow a map change only while the controller is disabled
  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready && ctrl_enable |=> $stable(
      {m_req_sc, m_req_bank, m_req_row, m_req_col, m_req_oor, m_req_spare_idx, m_req_spare_row}
  ));

  // A disabled map register holds its line for the decoder
  a_hold_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && !ctrl_enable |-> !s_req_ready);

  // The port never sends a line outside the mapped range
  a_no_oor :
  assert property (@(posedge clk) disable iff (!rst_n || oor_ok) m_req_valid |-> !m_req_oor);

  // Full throughput
  a_ready_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_ready && ctrl_enable |-> s_req_ready);

endmodule
