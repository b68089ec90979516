// Read-return crossbar from the two subchannel skids to the six port buffers
//
// Each cycle every subchannel line that is not blocked is taken into one output
// register per subchannel and steered to its port. When both subchannels hold a
// line for the same port, one waits and the priority flips, so the two take turns.

`include "sl_defs.vh"

module sl_rtn_xbar (
    input wire clk,
    input wire rst_n,

    // Lines from the two subchannels
    input  wire [               `SL_NUM_SC-1:0] s_rtn_valid,
    output wire [               `SL_NUM_SC-1:0] s_rtn_ready,
    input  wire [    `SL_NUM_SC*`SL_PORT_W-1:0] s_rtn_port,
    input  wire [`SL_NUM_SC*`SL_RTN_SLOT_W-1:0] s_rtn_slot,
    input  wire [    `SL_NUM_SC*`SL_LINE_W-1:0] s_rtn_data,
    input  wire [`SL_NUM_SC*`SL_AXI_RESP_W-1:0] s_rtn_resp,

    // Lines into the six return buffers
    output wire [               `SL_NUM_PORTS-1:0] m_rtn_valid,
    output wire [`SL_NUM_PORTS*`SL_RTN_SLOT_W-1:0] m_rtn_slot,
    output wire [    `SL_NUM_PORTS*`SL_LINE_W-1:0] m_rtn_data,
    output wire [`SL_NUM_PORTS*`SL_AXI_RESP_W-1:0] m_rtn_resp
);

  wire    [    `SL_PORT_W-1:0] port0;
  wire    [    `SL_PORT_W-1:0] port1;
  wire                         clash;
  wire    [    `SL_NUM_SC-1:0] take;

  // Priority: 0 favours subchannel 0
  reg                          prio_reg;

  reg     [    `SL_NUM_SC-1:0] line_valid_reg;
  reg     [    `SL_PORT_W-1:0] line_port_reg  [0:`SL_NUM_SC-1];
  reg     [`SL_RTN_SLOT_W-1:0] line_slot_reg  [0:`SL_NUM_SC-1];
  reg     [    `SL_LINE_W-1:0] line_data_reg  [0:`SL_NUM_SC-1];
  reg     [`SL_AXI_RESP_W-1:0] line_resp_reg  [0:`SL_NUM_SC-1];

  integer                      sc;

  // Conflict and priority
  assign port0       = s_rtn_port[0*`SL_PORT_W+:`SL_PORT_W];
  assign port1       = s_rtn_port[1*`SL_PORT_W+:`SL_PORT_W];
  assign clash       = s_rtn_valid[0] && s_rtn_valid[1] && (port0 == port1);
  assign s_rtn_ready = {!clash || prio_reg, !clash || !prio_reg} & {`SL_NUM_SC{rst_n}};
  assign take        = s_rtn_valid & s_rtn_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      prio_reg <= 1'b0;
    end else if (clash) begin
      prio_reg <= !prio_reg;
    end
  end

  // Line registers, one per subchannel
  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= {`SL_NUM_SC{1'b0}};
    end else begin
      line_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    for (sc = 0; sc < `SL_NUM_SC; sc = sc + 1) begin
      if (take[sc]) begin
        line_port_reg[sc] <= s_rtn_port[sc*`SL_PORT_W+:`SL_PORT_W];
        line_slot_reg[sc] <= s_rtn_slot[sc*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W];
        line_data_reg[sc] <= s_rtn_data[sc*`SL_LINE_W+:`SL_LINE_W];
        line_resp_reg[sc] <= s_rtn_resp[sc*`SL_AXI_RESP_W+:`SL_AXI_RESP_W];
      end
    end
  end

  // Steering to the ports
  genvar p;
  generate
    for (p = 0; p < `SL_NUM_PORTS; p = p + 1) begin : g_port
      wire hit0;
      wire hit1;

      assign hit0 = line_valid_reg[0] && (line_port_reg[0] == p);
      assign hit1 = line_valid_reg[1] && (line_port_reg[1] == p);

      assign m_rtn_valid[p] = rst_n && (hit0 || hit1);
      assign m_rtn_slot[p*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W] = hit1 ? line_slot_reg[1] :
          line_slot_reg[0];
      assign m_rtn_data[p*`SL_LINE_W+:`SL_LINE_W] = hit1 ? line_data_reg[1] : line_data_reg[0];
      assign m_rtn_resp[p*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] = hit1 ? line_resp_reg[1] :
          line_resp_reg[0];
    end
  endgenerate

endmodule
