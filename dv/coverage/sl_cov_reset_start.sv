// Coverage counts from the last clock of the first reset

module sl_cov_reset_start (
    input wire clk,
    input wire rst_n
);

  import "DPI-C" function void sl_cov_reset_held();
  import "DPI-C" function void sl_cov_reset_released();

  bit reset_seen = 0;
  bit released = 0;

  // Counts are cleared at every falling edge while the first reset is held. A bench that
  // releases reset just after a rising edge keeps that last reset edge, and in the top level
  // each unit leaves reset one register after rst_n, so the reset branches still count.
  always @(negedge clk) begin
    if (rst_n === 1'b0 && !released) begin
      reset_seen <= 1'b1;
      sl_cov_reset_held();
    end
  end

  // Release on the reset's own change, ahead of any falling edge, to stop every instance
  // from clearing again
  always @(rst_n) begin
    if (rst_n === 1'b1 && reset_seen && !released) begin
      released = 1'b1;
      sl_cov_reset_released();
    end
  end

endmodule
