// Weighted round robin over the eight requesters
//
// Every requester holds a credit loaded from its weight. A pick goes round robin over the
// eligible requesters that still have credit and spends one. When no eligible requester
// has credit, the round ends: every credit is reloaded in the same cycle with its weight
// plus what is left of it, at most two weights more, and the pick goes over those with a
// non-zero weight, and only when there is none of those over all eligible requesters.
// The round is held open, with no pick, while a port with credit left waits at its
// limit, so that a port whose lines take longer still gets its weight's worth of every
// round, and the carried credit gives back what a port without a request up at the end
// of a round has missed. The three round-robin picks are made side by side and the late
// eligibility only selects one of them.

`include "sl_defs.vh"

module sl_qos_wrr #(
    parameter [`SL_WEIGHT_W-1:0] RESET_PORT_WEIGHT  = 8'd1,
    parameter [`SL_WEIGHT_W-1:0] RESET_SCRUB_WEIGHT = 8'd1,
    parameter [`SL_WEIGHT_W-1:0] RESET_COPY_WEIGHT  = 8'd1
) (
    input wire clk,
    input wire rst_n,

    // Weights in force, and those loaded by a commit
    input wire [`SL_NUM_REQ*`SL_WEIGHT_W-1:0] weight,
    input wire [`SL_NUM_REQ*`SL_WEIGHT_W-1:0] weight_next,
    input wire                                commit,

    input  wire [`SL_NUM_REQ-1:0] eligible,
    input  wire [`SL_NUM_REQ-1:0] blocked,
    input  wire [`SL_NUM_REQ-1:0] urgent,
    input  wire                   take,
    output wire [`SL_NUM_REQ-1:0] pick,
    output wire                   hold,

    output wire [`SL_NUM_REQ*(`SL_WEIGHT_W+2)-1:0] credit
);

  localparam NR = `SL_NUM_REQ;
  localparam WW = `SL_WEIGHT_W;
  localparam CW = WW + 2;
  localparam HW = 10;

  // A round is held open for at most this many cycles of waiting in a row, because a
  // port's entries can stay in a stalled queue for long
  localparam [HW-1:0] HOLD_MAX = 10'd1023;

  localparam [NR-1:0] RESET_HAS_WEIGHT = {
    RESET_COPY_WEIGHT != 0, RESET_SCRUB_WEIGHT != 0, {(NR - 2) {RESET_PORT_WEIGHT != 0}}
  };

  integer r;

  // Reset weight of requester n: ports, then the scrubber and the copy engine
  function [WW-1:0] reset_weight;
    input integer n;
    begin
      if (n == {29'd0, `SL_REQ_COPY}) reset_weight = RESET_COPY_WEIGHT;
      else if (n == {29'd0, `SL_REQ_SCRUB}) reset_weight = RESET_SCRUB_WEIGHT;
      else reset_weight = RESET_PORT_WEIGHT;
    end
  endfunction

  reg  [CW-1:0] credit_reg      [0:NR-1];
  reg  [NR-1:0] has_credit_reg;
  reg  [NR-1:0] has_weight_reg;
  reg  [NR-1:0] above_reg;
  reg  [HW-1:0] hold_count_reg;

  reg  [CW-1:0] spent           [0:NR-1];
  reg  [CW-1:0] refill          [0:NR-1];
  reg  [WW-1:0] weight_of;
  reg  [NR-1:0] spent_nonzero;
  reg  [NR-1:0] has_weight_next;
  wire [NR-1:0] with_credit;
  wire [NR-1:0] with_weight;
  wire [NR-1:0] pick_credit;
  wire [NR-1:0] pick_weight;
  wire [NR-1:0] pick_any;
  wire          reload;
  wire          waiting;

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
  // An eligible streaming port ends the hold, so that no streaming read waits for it
  assign waiting = reload & |(blocked & has_credit_reg) & ~|(eligible & urgent) &
      (hold_count_reg != HOLD_MAX);
  assign pick = !reload ? pick_credit :
      (waiting ? {NR{1'b0}} : (|with_weight ? pick_weight : pick_any));
  assign hold = take & waiting;

  // Credit after a pick, from the credit held or from a reload. The refill only depends
  // on registers, so the late reload flag and pick only select.
  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      has_weight_next[r] = |weight_next[r*WW+:WW];
      weight_of = weight[r*WW+:WW];
      refill[r] = {2'b0, weight_of} +
          ((credit_reg[r] > {1'b0, weight_of, 1'b0}) ? {1'b0, weight_of, 1'b0} : credit_reg[r]);
      if (reload) begin
        spent[r] = (pick[r] && has_weight_reg[r]) ? refill[r] - 1'b1 : refill[r];
        spent_nonzero[r] = pick[r] ? |refill[r][CW-1:1] : |refill[r];
      end else begin
        spent[r] = (pick[r] && has_credit_reg[r]) ? credit_reg[r] - 1'b1 : credit_reg[r];
        spent_nonzero[r] = pick[r] ? |credit_reg[r][CW-1:1] : has_credit_reg[r];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < NR; r = r + 1) begin
        credit_reg[r] <= {2'b0, reset_weight(r)};
      end
      has_credit_reg <= RESET_HAS_WEIGHT;
      has_weight_reg <= RESET_HAS_WEIGHT;
      above_reg <= {NR{1'b0}};
      hold_count_reg <= {HW{1'b0}};
    end else begin
      if (commit) begin
        for (r = 0; r < NR; r = r + 1) credit_reg[r] <= {2'b0, weight_next[r*WW+:WW]};
        has_credit_reg <= has_weight_next;
        has_weight_reg <= has_weight_next;
      end else if (take && |pick) begin
        for (r = 0; r < NR; r = r + 1) credit_reg[r] <= spent[r];
        has_credit_reg <= spent_nonzero;
      end
      if (take && |pick) above_reg <= ~(pick | (pick - 1'b1));
      if (commit || (take && !waiting)) begin
        hold_count_reg <= {HW{1'b0}};
      end else if (take) begin
        hold_count_reg <= hold_count_reg + 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_credit
      assign credit[g*CW+:CW] = credit_reg[g];
    end
  endgenerate

endmodule
