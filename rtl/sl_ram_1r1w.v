// One-read one-write RAM wrapper with byte enables and a registered read port
//
// Behavioural model in simulation. The read data of a cycle that also writes
// the same address is the old contents. With SL_RAM_MACROS defined (synthesis
// and layout) the array maps onto 64 x 64 one-read one-write register-file
// macros of the kit, up to 64 words deep.

`include "sl_defs.vh"

module sl_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    parameter DATA_W = 256,
    parameter BYTE_W = 8
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [       ADDR_W-1:0] wr_addr,
    input  wire [       DATA_W-1:0] wr_data,
    input  wire [DATA_W/BYTE_W-1:0] wr_be,
    input  wire                     rd_en,
    input  wire [       ADDR_W-1:0] rd_addr,
    output wire [       DATA_W-1:0] rd_data
);

  localparam LANES = DATA_W / BYTE_W;

`ifdef SL_RAM_MACROS
  // Kit macros: 64 x 64 register files side by side, one bit mask per lane
  localparam MACRO_W = 64;
  localparam SLICES = (DATA_W + MACRO_W - 1) / MACRO_W;

  wire [SLICES*MACRO_W-1:0] wr_data_pad;
  wire [SLICES*MACRO_W-1:0] wr_mask_pad;
  wire [SLICES*MACRO_W-1:0] rd_data_pad;
  wire [               5:0] wr_addr_pad;
  wire [               5:0] rd_addr_pad;

  genvar bit_index;
  genvar slice;

  assign wr_data_pad = {{(SLICES * MACRO_W - DATA_W) {1'b0}}, wr_data};
  assign wr_addr_pad = {{(6 - ADDR_W) {1'b0}}, wr_addr};
  assign rd_addr_pad = {{(6 - ADDR_W) {1'b0}}, rd_addr};

  generate
    for (bit_index = 0; bit_index < SLICES * MACRO_W; bit_index = bit_index + 1) begin : g_mask
      if (bit_index < DATA_W) begin : g_used
        assign wr_mask_pad[bit_index] = wr_be[bit_index/BYTE_W];
      end else begin : g_pad
        assign wr_mask_pad[bit_index] = 1'b0;
      end
    end

    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr_pad),
          .rdata_out(rd_data_pad[slice*MACRO_W+:MACRO_W]),
          .wen_in   (wr_en),
          .waddr_in (wr_addr_pad),
          .wdata_in (wr_data_pad[slice*MACRO_W+:MACRO_W]),
          .wmask_in (wr_mask_pad[slice*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  assign rd_data = rd_data_pad[DATA_W-1:0];
`else
  reg     [DATA_W-1:0] mem         [0:DEPTH-1];
  reg     [DATA_W-1:0] rd_data_reg;

  integer              lane;

  always @(posedge clk) begin
    if (wr_en) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (wr_be[lane]) begin
          mem[wr_addr][lane*BYTE_W+:BYTE_W] <= wr_data[lane*BYTE_W+:BYTE_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;
`endif

endmodule
