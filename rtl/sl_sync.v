// Two-flop synchronizer wrapper for single-bit asynchronous inputs

`include "sl_defs.vh"

module sl_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    input  wire async_in,
    output wire sync_out
);

  reg [STAGES-1:0] stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], async_in};
    end
  end

  assign sync_out = stage_reg[STAGES-1];

endmodule
