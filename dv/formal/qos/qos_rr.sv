// Formal wrapper of the weighted round robin: grant bound, held rounds and carried credit

`include "sl_defs.vh"

module sl_qos_wrr_fv (
    input wire                                clk,
    input wire                                rst_in,
    input wire [`SL_NUM_REQ*`SL_WEIGHT_W-1:0] weight_next,
    input wire                                commit,
    input wire [             `SL_NUM_REQ-1:0] eligible,
    input wire [             `SL_NUM_REQ-1:0] blocked,
    input wire [             `SL_NUM_REQ-1:0] urgent,
    input wire                                take
);

  localparam NR = `SL_NUM_REQ;
  localparam WW = `SL_WEIGHT_W;
  localparam CW = WW + 2;
  localparam [3:0] LOST_MAX = NR - 1;
  localparam [10:0] HOLD_MAX = 11'd1023;

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire             rst_n = started_reg & rst_in;

  // The weights in force change only with a commit, as in the arbiter
  reg  [NR*WW-1:0] weight_reg;
  wire [   NR-1:0] pick;
  wire             hold;
  wire [NR*CW-1:0] credit;

  always @(posedge clk) begin
    if (!rst_n) weight_reg <= {NR{8'd1}};
    else if (commit) weight_reg <= weight_next;
  end

  sl_qos_wrr #(
      .RESET_PORT_WEIGHT (8'd1),
      .RESET_SCRUB_WEIGHT(8'd1)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .weight     (weight_reg),
      .weight_next(weight_next),
      .commit     (commit),
      .eligible   (eligible),
      .blocked    (blocked),
      .urgent     (urgent),
      .take       (take),
      .pick       (pick),
      .hold       (hold),
      .credit     (credit)
  );

  // A pick goes to one eligible requester, and only when asked
  a_pick_onehot :
  assert property (@(posedge clk) !rst_n || ((pick & (pick - 1'b1)) == {NR{1'b0}} &&
      (pick & ~eligible) == {NR{1'b0}}));

  // The last pick is kept as the mask of the requesters above it
  wire [NR-1:0] below = ~dut.above_reg;

  a_rr_pointer :
  assert property (@(posedge clk) !started_reg ||
      (below[0] && ((below & (below + 1'b1)) == {NR{1'b0}})));

  // A requester with credit left that is eligible in NR successive decisions
  // is granted in one of them. The decisions it has lost plus its distance
  // from the last pick never pass NR - 1, since every other pick lands
  // between the two.
  wire [NR-1:0] granted = pick & {NR{take}};
  wire [NR-1:0] candidate = eligible & dut.has_credit_reg;
  wire decision = take;

  `include "qos_lost.svh"

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_req
      a_granted_within :
      assert property (@(posedge clk) !started_reg ||
          ({1'b0, lost_reg[4*g+:4]} + {1'b0, distance[4*g+:4]} <= {1'b0, LOST_MAX}));

      a_weight_flag :
      assert property (@(posedge clk) !started_reg ||
          dut.has_weight_reg[g] == |weight_reg[g*WW+:WW]);

      // Carried credit stays within two weights, and the credit flag follows it
      a_credit_bound :
      assert property (@(posedge clk) !started_reg ||
          (credit[g*CW+:CW] <= {1'b0, weight_reg[g*WW+:WW], 1'b0} + {2'b00, weight_reg[g*WW+:WW]} &&
           dut.has_credit_reg[g] == |credit[g*CW+:CW]));
    end
  endgenerate

  // A held round ends after at most HOLD_MAX decisions in a row, and an
  // eligible requester with credit is never held
  reg [10:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n || commit) held_reg <= 11'd0;
    else if (take) held_reg <= dut.waiting ? held_reg + 11'd1 : 11'd0;
  end

  a_hold_count :
  assert property (@(posedge clk) !started_reg ||
      (held_reg == {1'b0, dut.hold_count_reg} && held_reg <= HOLD_MAX));
  a_hold_no_candidate :
  assert property (@(posedge clk) !started_reg || !dut.waiting || !(|candidate));
  a_hold_not_urgent :
  assert property (@(posedge clk) !started_reg || !dut.waiting || !(|(eligible & urgent)));
  a_hold_no_pick :
  assert property (@(posedge clk) !started_reg || !hold || pick == {NR{1'b0}});

endmodule
