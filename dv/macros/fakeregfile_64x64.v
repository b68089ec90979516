// Simulation model of the kit's 64 x 64 one-read one-write register file

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam WORDS = 64;
  localparam BITS = 64;

  reg     [BITS-1:0] mem       [0:WORDS-1];

  integer            word;
  integer            bit_index;

  // Write port, one mask bit per data bit
  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in === 1'b1 && ^waddr_in === 1'bx)) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {BITS{1'bx}};
      end
    end else if (wen_in === 1'b1) begin
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index] === 1'b1) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end else if (wmask_in[bit_index] !== 1'b0) begin
          mem[waddr_in][bit_index] <= 1'bx;
        end
      end
    end
  end

  // Read port, registered on the rising edge of rclk. The Liberty gives
  // rdata_out only as an arc from that edge and says nothing of a read that
  // meets a write, so we take the contents before the write (both ports
  // sample on the same edge) and hold the output while ren_in is low.
  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in === 1'b1 && ^raddr_in === 1'bx)) begin
      rdata_out <= {BITS{1'bx}};
    end else if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
