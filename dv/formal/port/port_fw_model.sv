// Reference model of the firewall verdict of one burst direction
//
// We keep our own copy of the working windows, loaded at reset and in every
// commit cycle, and judge the burst taken in this cycle against it. The range
// check needs MAP_CFG one cycle later, so it is applied by the wrapper through
// hi_addr and range_ok.

`include "sl_defs.vh"

module port_fw_model #(
    parameter WRITE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                         commit,
    input wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_base,
    input wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_limit,
    input wire [   `SL_APB_DATA_W-1:0] cfg_map_cfg,

    input  wire [ `SL_AXI_ADDR_W-1:0] addr,
    input  wire [  `SL_AXI_LEN_W-1:0] len,
    input  wire [ `SL_AXI_SIZE_W-1:0] size,
    input  wire [`SL_AXI_BURST_W-1:0] burst,
    output wire                       window_ok,
    output wire [   `SL_AXI_ADDR_W:0] hi_addr,
    input  wire [   `SL_AXI_ADDR_W:0] range_addr,
    output wire                       range_ok
);

  localparam HI_W = `SL_AXI_ADDR_W + 1;
  localparam [31:0] BASE0_RESET = `SL_FW_BASE0_RESET;
  localparam [31:0] LIMIT0_RESET = `SL_FW_LIMIT0_RESET;
  localparam EN_BIT = WRITE ? `SL_FW_BASE_WE : `SL_FW_BASE_RE;

  reg [`SL_FW_WINDOWS*32-1:0] base_reg;
  reg [`SL_FW_WINDOWS*32-1:0] limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg  <= {{(`SL_FW_WINDOWS - 1) * 32{1'b0}}, BASE0_RESET};
      limit_reg <= {{(`SL_FW_WINDOWS - 1) * 32{1'b0}}, LIMIT0_RESET};
    end else if (commit) begin
      base_reg  <= cfg_fw_base;
      limit_reg <= cfg_fw_limit;
    end
  end

  // Lowest and highest byte of the burst
  wire [HI_W-1:0] beat_bytes = {{(HI_W - 1) {1'b0}}, 1'b1} << size;
  wire [HI_W-1:0] beats = {{(HI_W - `SL_AXI_LEN_W) {1'b0}}, len} + 1'b1;
  wire [HI_W-1:0] start = {1'b0, addr};
  wire [HI_W-1:0] aligned = start & ~(beat_bytes - 1'b1);
  wire [HI_W-1:0] container = beats << size;
  wire [HI_W-1:0] lo_addr = (burst == `SL_BURST_WRAP) ? (start & ~(container - 1'b1)) : start;

  assign hi_addr = (burst == `SL_BURST_INCR) ? aligned + container - 1'b1 :
      (burst == `SL_BURST_WRAP) ? lo_addr + container - 1'b1 : aligned + beat_bytes - 1'b1;

  // One enabled window must hold the pages of both bytes
  wire    [HI_W-13:0] lo_page = lo_addr[HI_W-1:12];
  wire    [HI_W-13:0] hi_page = hi_addr[HI_W-1:12];
  reg                 hit;
  integer             w;

  always @(*) begin
    hit = 1'b0;
    for (w = 0; w < `SL_FW_WINDOWS; w = w + 1) begin
      if (base_reg[w*32+EN_BIT] &&
          ({1'b0, base_reg[w*32+:`SL_FW_PAGE_W]} <= lo_page) &&
          (lo_page <= {1'b0, limit_reg[w*32+:`SL_FW_PAGE_W]}) &&
          ({1'b0, base_reg[w*32+:`SL_FW_PAGE_W]} <= hi_page) &&
          (hi_page <= {1'b0, limit_reg[w*32+:`SL_FW_PAGE_W]}))
        hit = 1'b1;
    end
  end

  assign window_ok = hit;

  // Range from MAP_CFG
  wire [6:0] range_bits = 7'd19 + {6'd0, cfg_map_cfg[`SL_MAP_CFG_RANK_EN]} +
      {2'd0, cfg_map_cfg[`SL_MAP_CFG_ROW_BITS]};
  assign range_ok = (range_addr >> range_bits) == {HI_W{1'b0}};

endmodule
