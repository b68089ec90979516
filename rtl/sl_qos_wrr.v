// Weighted round robin over the seven requesters
//
// Every requester holds a credit loaded from its weight. A pick goes round robin over the
// eligible requesters that still have credit and spends one. When no eligible requester
// has credit, every credit is reloaded in the same cycle and the pick goes over those with
// a non-zero weight, and only when there is none of those over all eligible requesters.

`include "sl_defs.vh"

module sl_qos_wrr #(
    parameter [`SL_WEIGHT_W-1:0] RESET_PORT_WEIGHT  = 8'd1,
    parameter [`SL_WEIGHT_W-1:0] RESET_SCRUB_WEIGHT = 8'd1
) (
    input wire clk,
    input wire rst_n,

    // Weights in force, and those loaded by a commit
    input wire [`SL_NUM_REQ*`SL_WEIGHT_W-1:0] weight,
    input wire [`SL_NUM_REQ*`SL_WEIGHT_W-1:0] weight_next,
    input wire                                commit,

    input  wire [`SL_NUM_REQ-1:0] eligible,
    input  wire                   take,
    output wire [`SL_NUM_REQ-1:0] pick,

    output wire [`SL_NUM_REQ*`SL_WEIGHT_W-1:0] credit
);

  localparam NR = `SL_NUM_REQ;
  localparam WW = `SL_WEIGHT_W;

  integer          r;

  reg     [WW-1:0] credit_reg  [0:NR-1];
  reg     [NR-1:0] above_reg;

  reg     [NR-1:0] has_credit;
  reg     [NR-1:0] has_weight;
  reg     [WW-1:0] spent       [0:NR-1];
  reg     [WW-1:0] base;
  wire    [NR-1:0] with_credit;
  wire    [NR-1:0] with_weight;
  wire    [NR-1:0] candidates;
  wire    [NR-1:0] upper;
  wire    [NR-1:0] pool;
  wire             reload;

  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      has_credit[r] = |credit_reg[r];
      has_weight[r] = |weight[r*WW+:WW];
      base = reload ? weight[r*WW+:WW] : credit_reg[r];
      spent[r] = (pick[r] && |base) ? base - 1'b1 : base;
    end
  end

  assign with_credit = eligible & has_credit;
  assign with_weight = eligible & has_weight;
  assign reload = ~|with_credit;
  assign candidates = !reload ? with_credit : (|with_weight ? with_weight : eligible);

  // Round robin: lowest candidate above the last pick, else lowest candidate
  assign upper = candidates & above_reg;
  assign pool = |upper ? upper : candidates;
  assign pick = pool & (~pool + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < NR; r = r + 1) begin
        credit_reg[r] <= (r == NR - 1) ? RESET_SCRUB_WEIGHT : RESET_PORT_WEIGHT;
      end
      above_reg <= {NR{1'b0}};
    end else begin
      if (commit) begin
        for (r = 0; r < NR; r = r + 1) credit_reg[r] <= weight_next[r*WW+:WW];
      end else if (take && |pick) begin
        for (r = 0; r < NR; r = r + 1) credit_reg[r] <= spent[r];
      end
      if (take && |pick) above_reg <= ~(pick | (pick - 1'b1));
    end
  end

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_credit
      assign credit[g*WW+:WW] = credit_reg[g];
    end
  endgenerate

endmodule
