// Age-matrix pick split over two cycles
//
// The first cycle finds the oldest candidate inside each group of entries and
// records whether a candidate of another group is older than it. The second
// cycle keeps the one group winner that nothing beats, so no single cycle
// holds a full-width priority chain followed by the field mux.

`include "sl_defs.vh"

module sl_sched_age_pick #(
    parameter N      = 64,
    parameter GROUPS = 8
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire [  N-1:0] cand,
    input  wire [N*N-1:0] older,
    output wire [  N-1:0] win,
    output wire           any
);

  localparam SIZE = N / GROUPS;

  reg  [     N-1:0] local_win_reg;
  reg  [GROUPS-1:0] group_valid_reg;
  reg  [GROUPS-1:0] group_beaten_reg;

  wire [     N-1:0] local_win;
  wire [     N-1:0] outside_beaten;
  wire [GROUPS-1:0] group_valid;
  wire [GROUPS-1:0] group_beaten;

  genvar i;
  genvar g;

  // Stage 1, per entry
  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      localparam [N-1:0] GROUP_MASK = {{(N - SIZE) {1'b0}}, {SIZE{1'b1}}} << ((i / SIZE) * SIZE);
      wire [N-1:0] older_cand = cand & older[i*N+:N];
      assign local_win[i]      = cand[i] & ~|(older_cand & GROUP_MASK);
      assign outside_beaten[i] = |(older_cand & ~GROUP_MASK);
    end

    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign group_valid[g]  = |cand[g*SIZE+:SIZE];
      assign group_beaten[g] = |(local_win[g*SIZE+:SIZE] & outside_beaten[g*SIZE+:SIZE]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      local_win_reg    <= {N{1'b0}};
      group_valid_reg  <= {GROUPS{1'b0}};
      group_beaten_reg <= {GROUPS{1'b0}};
    end else begin
      local_win_reg    <= local_win;
      group_valid_reg  <= group_valid;
      group_beaten_reg <= group_beaten;
    end
  end

  // Stage 2, across groups
  generate
    for (i = 0; i < N; i = i + 1) begin : g_win
      assign win[i] = local_win_reg[i] & group_valid_reg[i/SIZE] & ~group_beaten_reg[i/SIZE];
    end
  endgenerate

  assign any = |group_valid_reg;

endmodule
