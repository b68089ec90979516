// Unit reset and clock as its bound checker sees them

module sl_rst_view (
    input  wire  clk,
    input  wire  rst_n,
    output logic rst_n_seen,
    output wire  clk_checked
);

  // A unit's reset can come from a register that changes at the rising edge,
  // and a disable iff reads the value after that edge. The view follows rst_n
  // only while clk is low, so across each rising edge it holds what the unit
  // samples there.
  logic known = 1'b0;

  always_latch begin
    if (!clk) begin
      rst_n_seen = (rst_n === 1'b1);
      if (rst_n === 1'b0) known = 1'b1;
    end
  end

  // Until the unit's reset has first been asserted (at power-up, behind the
  // top's reset registers) its state is undefined, so the checker's clock is
  // held off. A two-state simulator starts that reset at a random value rather
  // than unknown, which is why we wait for a 0 and not for any known value.
  assign clk_checked = clk & known;

endmodule
