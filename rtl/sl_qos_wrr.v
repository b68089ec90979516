// Weighted round robin over the seven requesters
//
// Every requester holds a credit loaded from its weight. A pick goes round robin over the
// eligible requesters that still have credit and spends one. When no eligible requester
// has credit, every credit is reloaded in the same cycle and the pick goes over those with
// a non-zero weight, and only when there is none of those over all eligible requesters.
// The three round-robin picks are made side by side and the late eligibility only selects
// one of them, and the "has credit" and "has weight" flags are kept in registers.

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

  reg     [WW-1:0] credit_reg      [0:NR-1];
  reg     [NR-1:0] has_credit_reg;
  reg     [NR-1:0] has_weight_reg;
  reg     [NR-1:0] above_reg;

  reg     [WW-1:0] spent           [0:NR-1];
  reg     [NR-1:0] spent_nonzero;
  reg     [NR-1:0] has_weight_next;
  wire    [NR-1:0] with_credit;
  wire    [NR-1:0] with_weight;
  wire    [NR-1:0] pick_credit;
  wire    [NR-1:0] pick_weight;
  wire    [NR-1:0] pick_any;
  wire             reload;

  // Round robin: lowest candidate above the last pick, else lowest candidate
  function [NR-1:0] round_robin;
    input [NR-1:0] candidates;
    input [NR-1:0] above;
    reg [NR-1:0] pool;
    begin
      pool = |(candidates & above) ? candidates & above : candidates;
      round_robin = pool & (~pool + 1'b1);
    end
  endfunction

  assign with_credit = eligible & has_credit_reg;
  assign with_weight = eligible & has_weight_reg;
  assign reload = ~|with_credit;

  assign pick_credit = round_robin(with_credit, above_reg);
  assign pick_weight = round_robin(with_weight, above_reg);
  assign pick_any = round_robin(eligible, above_reg);
  assign pick = !reload ? pick_credit : (|with_weight ? pick_weight : pick_any);

  // Credit after a pick, from the credit held or from a reload
  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      has_weight_next[r] = |weight_next[r*WW+:WW];
      if (reload) begin
        spent[r] = (pick[r] && has_weight_reg[r]) ? weight[r*WW+:WW] - 1'b1 : weight[r*WW+:WW];
        spent_nonzero[r] = pick[r] ? |weight[r*WW+1+:WW-1] : has_weight_reg[r];
      end else begin
        spent[r] = (pick[r] && has_credit_reg[r]) ? credit_reg[r] - 1'b1 : credit_reg[r];
        spent_nonzero[r] = pick[r] ? |credit_reg[r][WW-1:1] : has_credit_reg[r];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < NR; r = r + 1) begin
        credit_reg[r] <= (r == NR - 1) ? RESET_SCRUB_WEIGHT : RESET_PORT_WEIGHT;
      end
      has_credit_reg <= {RESET_SCRUB_WEIGHT != 0, {(NR - 1) {RESET_PORT_WEIGHT != 0}}};
      has_weight_reg <= {RESET_SCRUB_WEIGHT != 0, {(NR - 1) {RESET_PORT_WEIGHT != 0}}};
      above_reg <= {NR{1'b0}};
    end else begin
      if (commit) begin
        for (r = 0; r < NR; r = r + 1) credit_reg[r] <= weight_next[r*WW+:WW];
        has_credit_reg <= has_weight_next;
        has_weight_reg <= has_weight_next;
      end else if (take && |pick) begin
        for (r = 0; r < NR; r = r + 1) credit_reg[r] <= spent[r];
        has_credit_reg <= spent_nonzero;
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
