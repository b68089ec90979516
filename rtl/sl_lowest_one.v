// Lowest set bit of a vector
//
// The lowest set bit comes out one-hot and as its index, and valid tells a
// nonzero input. A vector that is known to hold at most one set bit is passed
// with ONE_HOT set, which leaves out the priority mask and keeps the encoder.

module sl_lowest_one #(
    parameter WIDTH   = 64,
    parameter INDEX_W = 6,
    parameter ONE_HOT = 0
) (
    input  wire [  WIDTH-1:0] vec,
    output wire [  WIDTH-1:0] onehot,
    output wire [INDEX_W-1:0] index,
    output wire               valid
);

  genvar i;
  genvar b;

  // Priority mask
  generate
    if (ONE_HOT != 0) begin : g_given
      assign onehot = vec;
    end else begin : g_priority
      for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
        localparam [WIDTH-1:0] BELOW = ({{(WIDTH - 1) {1'b0}}, 1'b1} << i) - 1'b1;
        assign onehot[i] = vec[i] & ~|(vec & BELOW);
      end
    end
  endgenerate

  // Index encode
  generate
    for (b = 0; b < INDEX_W; b = b + 1) begin : g_encode
      wire [WIDTH-1:0] has_bit;
      for (i = 0; i < WIDTH; i = i + 1) begin : g_index
        localparam [31:0] INDEX = i;
        assign has_bit[i] = INDEX[b];
      end
      assign index[b] = |(onehot & has_bit);
    end
  endgenerate

  assign valid = |vec;

endmodule
