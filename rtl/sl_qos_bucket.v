// Token bucket of one port, level in 1/256 line

`include "sl_defs.vh"

module sl_qos_bucket #(
    parameter [`SL_BURST_TOK_W-1:0] RESET_BURST = 8'd16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [     `SL_RATE_W-1:0] rate,
    input  wire [`SL_BURST_TOK_W-1:0] burst,
    input  wire                       grant,
    output wire                       tokens_ok,
    output wire [`SL_BURST_TOK_W+7:0] level
);

  localparam LEVEL_W = `SL_BURST_TOK_W + 8;
  localparam [LEVEL_W-1:0] RESET_LEVEL = {(RESET_BURST == 0) ? 8'd1 : RESET_BURST, 8'h00};

  reg  [LEVEL_W-1:0] level_reg;
  reg                tokens_ok_reg;
  wire [LEVEL_W-1:0] cap;
  wire [  LEVEL_W:0] fill;
  wire [  LEVEL_W:0] fill_take;
  wire [LEVEL_W-1:0] level_keep;
  wire [LEVEL_W-1:0] level_take;

  // BURST 0 counts as 1
  assign cap = {(burst == {`SL_BURST_TOK_W{1'b0}}) ? 8'd1 : burst, 8'h00};

  // A grant is only made at level 256 or more, so the take value never goes negative
  assign fill = {1'b0, level_reg} + {{(LEVEL_W + 1 - `SL_RATE_W) {1'b0}}, rate};
  assign fill_take = fill - 17'h100;
  assign level_keep = (fill > {1'b0, cap}) ? cap : fill[LEVEL_W-1:0];
  assign level_take = (fill_take > {1'b0, cap}) ? cap : fill_take[LEVEL_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= RESET_LEVEL;
      tokens_ok_reg <= |RESET_LEVEL[LEVEL_W-1:8];
    end else begin
      level_reg <= grant ? level_take : level_keep;
      tokens_ok_reg <= grant ? |level_take[LEVEL_W-1:8] : |level_keep[LEVEL_W-1:8];
    end
  end

  // At least one whole line, kept in its own register for the grant
  assign tokens_ok = tokens_ok_reg;
  assign level = level_reg;

endmodule
