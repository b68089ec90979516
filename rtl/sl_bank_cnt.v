// Timing down-counter with max-load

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

  reg  [W-1:0] count_reg;
  wire [W-1:0] count_dec;
  wire         take_load;

  assign count_dec = (count_reg == {W{1'b0}}) ? {W{1'b0}} : count_reg - 1'b1;
  assign take_load = load && (load_value > count_dec);

  // Decided without the load compare to keep it off the output path
  assign free_next = (count_reg <= {{(W - 1) {1'b0}}, 1'b1}) &&
      !(load && (load_value != {W{1'b0}}));

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {W{1'b0}};
    end else if (take_load) begin
      count_reg <= load_value;
    end else begin
      count_reg <= count_dec;
    end
  end

endmodule
