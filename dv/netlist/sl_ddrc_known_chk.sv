// Output checks of the block that hold for a netlist as well as for the RTL

module sl_ddrc_known_chk #(
    parameter OUT_W  = 1,
    parameter CTRL_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [OUT_W-1:0] outputs,
    input wire [CTRL_W-1:0] controls
);

  // The logic is reset from the edge after the first one that samples rst_n
  // low, so every output has its reset value from then until reset ends. Once
  // reset has taken effect the ready and valid outputs and irq are never
  // unknown.
  int low_edges = 0;
  bit reset_done = 0;
  int checks = 0;
  int errors = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if (low_edges >= 2) begin
        checks++;
        if ($isunknown(outputs)) begin
          errors++;
          if (errors <= 10) $error("[known] output unknown in reset: %b", outputs);
        end
      end
      low_edges++;
    end else begin
      if (low_edges >= 2) reset_done = 1;
      if (reset_done) begin
        checks++;
        if ($isunknown(controls)) begin
          errors++;
          if (errors <= 10) $error("[known] ready, valid or irq unknown: %b", controls);
        end
      end
      low_edges = 0;
    end
  end

  final begin
    $display("[known] %0d checks, %0d errors", checks, errors);
    if (checks == 0) $error("[known] the outputs were never checked");
  end

endmodule
