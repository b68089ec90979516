// Read return stage with a one-line skid
//
// Decoded lines cannot be stalled, so a line that meets a busy output goes to
// the skid. Forwards are launched only into an empty stage, which leaves the
// skid for a decode that arrives together with the forwarded line.

`include "sl_defs.vh"

module sl_sched_rtn (
    input wire clk,
    input wire rst_n,

    input wire                      dec_push,
    input wire [    `SL_PORT_W-1:0] dec_port,
    input wire [`SL_RTN_SLOT_W-1:0] dec_slot,
    input wire [    `SL_LINE_W-1:0] dec_data,
    input wire [`SL_AXI_RESP_W-1:0] dec_resp,

    input  wire                      fwd_push,
    input  wire [    `SL_PORT_W-1:0] fwd_port,
    input  wire [`SL_RTN_SLOT_W-1:0] fwd_slot,
    input  wire [    `SL_LINE_W-1:0] fwd_data,
    input  wire [`SL_AXI_RESP_W-1:0] fwd_resp,
    input  wire                      fwd_in_flight,
    output wire                      fwd_launch_ok,

    output wire                      m_rtn_valid,
    input  wire                      m_rtn_ready,
    output wire [    `SL_PORT_W-1:0] m_rtn_port,
    output wire [`SL_RTN_SLOT_W-1:0] m_rtn_slot,
    output wire [    `SL_LINE_W-1:0] m_rtn_data,
    output wire [`SL_AXI_RESP_W-1:0] m_rtn_resp,
    output wire                      overflow,
    output wire                      skid_valid,
    output wire                      empty
);

  localparam ITEM_W = `SL_PORT_W + `SL_RTN_SLOT_W + `SL_LINE_W + `SL_AXI_RESP_W;

  reg  [ITEM_W-1:0] head_reg;
  reg  [ITEM_W-1:0] skid_reg;
  reg  [       1:0] count_reg;

  reg  [ITEM_W-1:0] head_next;
  reg  [ITEM_W-1:0] skid_next;
  reg  [       2:0] count_next;

  wire [ITEM_W-1:0] dec_item;
  wire [ITEM_W-1:0] fwd_item;
  wire              pop;

  assign dec_item = {dec_port, dec_slot, dec_resp, dec_data};
  assign fwd_item = {fwd_port, fwd_slot, fwd_resp, fwd_data};
  assign pop      = (count_reg != 2'd0) & m_rtn_ready;

  always @* begin
    head_next  = head_reg;
    skid_next  = skid_reg;
    count_next = {1'b0, count_reg};
    if (pop) begin
      head_next  = skid_reg;
      count_next = count_next - 3'd1;
    end
    if (dec_push) begin
      if (count_next == 3'd0) head_next = dec_item;
      else skid_next = dec_item;
      count_next = count_next + 3'd1;
    end
    if (fwd_push) begin
      if (count_next == 3'd0) head_next = fwd_item;
      else skid_next = fwd_item;
      count_next = count_next + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 2'd0;
    end else begin
      count_reg <= (count_next > 3'd2) ? 2'd2 : count_next[1:0];
    end
  end

  always @(posedge clk) begin
    head_reg <= head_next;
    skid_reg <= skid_next;
  end

  // A forward needs the whole stage empty by the time its line arrives
  assign fwd_launch_ok = (count_next == 3'd0) & ~fwd_in_flight;
  assign overflow      = (count_next > 3'd2);

  assign m_rtn_valid   = (count_reg != 2'd0);
  assign m_rtn_port    = head_reg[ITEM_W-1-:`SL_PORT_W];
  assign m_rtn_slot    = head_reg[ITEM_W-1-`SL_PORT_W-:`SL_RTN_SLOT_W];
  assign m_rtn_resp    = head_reg[`SL_LINE_W+:`SL_AXI_RESP_W];
  assign m_rtn_data    = head_reg[`SL_LINE_W-1:0];
  assign skid_valid    = (count_reg == 2'd2);
  assign empty         = (count_reg == 2'd0);

endmodule
