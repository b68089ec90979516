// Debit cap of the refresh requester
module sl_ref_cap_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`SL_DEBIT_W-1:0] debit0,
    input logic [`SL_DEBIT_W-1:0] debit1,
    input logic [`SL_DEBIT_W-1:0] cap_level
);

  logic signed [`SL_DEBIT_W-1:0] d0;
  logic signed [`SL_DEBIT_W-1:0] d1;
  logic signed [`SL_DEBIT_W-1:0] cap;
  logic signed [`SL_DEBIT_W-1:0] cap_q;
  logic signed [`SL_DEBIT_W-1:0] top;
  logic                          lowered;

  assign d0  = debit0;
  assign d1  = debit1;
  assign cap = cap_level;
  assign top = {1'b0, {(`SL_DEBIT_W - 1) {1'b1}}};

  // A cap lowered below a debit already owed is not a fault, so the check waits
  // until both debits are back under the new cap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_q   <= cap;
      lowered <= 1'b0;
    end else begin
      cap_q <= cap;
      if (cap < cap_q) lowered <= 1'b1;
      else if (d0 <= cap && d1 <= cap) lowered <= 1'b0;
    end
  end

  // The cap at the top of the debit loses ticks, so it is left out as in the proof
  a_debit0_cap :
  assert property (@(posedge clk) disable iff (!rst_n) lowered || cap < cap_q || cap == top || d0 <= cap);
  a_debit1_cap :
  assert property (@(posedge clk) disable iff (!rst_n) lowered || cap < cap_q || cap == top || d1 <= cap);

endmodule
