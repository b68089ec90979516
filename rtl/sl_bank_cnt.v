// Timing down-counter with max-load, taking in the command of the previous cycle

`include "sl_defs.vh"

module sl_bank_cnt #(
    parameter W = `SL_T_W
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         load,
    input  wire [W-1:0] load_value,
    output wire         free_next
);

  // The register holds the count already stepped past the previous cycle, and the
  // previous cycle's load is applied on its output. free_next counts every command
  // up to the previous cycle, so the command of this cycle is applied by the
  // caller through a direct term.
  reg  [W-1:0] rest_reg;
  wire [W-1:0] count;

  assign count = (load && (load_value > rest_reg)) ? load_value : rest_reg;
  assign free_next = count <= {{(W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      rest_reg <= {W{1'b0}};
    end else if (count != {W{1'b0}}) begin
      rest_reg <= count - 1'b1;
    end else begin
      rest_reg <= {W{1'b0}};
    end
  end

endmodule
