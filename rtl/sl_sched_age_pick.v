// Age-matrix pick with registered group winners
//
// Every cycle we find the oldest candidate inside each group of entries and
// whether a candidate of another group is older than it, which names the one
// winning group. The fields of every group's winner and the one-hot winning
// group are registered, so the next cycle only selects among a few groups.
// The enable joins the winning group just ahead of its register, so a late
// choice between queues stays off the age compare.

`include "sl_defs.vh"

module sl_sched_age_pick #(
    parameter N      = 64,
    parameter GROUPS = 8,
    parameter W      = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                enable,
    input  wire [       N-1:0] cand,
    input  wire [     N*N-1:0] older,
    input  wire [     N*W-1:0] field,
    output wire [  GROUPS-1:0] win_group,
    output wire [GROUPS*W-1:0] win_field
);

  localparam SIZE = N / GROUPS;

  reg  [  GROUPS-1:0] win_group_reg;
  reg  [GROUPS*W-1:0] win_field_reg;

  wire [       N-1:0] local_win;
  wire [       N-1:0] outside_beaten;
  wire [  GROUPS-1:0] group_win;
  wire [GROUPS*W-1:0] group_field;

  genvar i;
  genvar g;
  genvar e;
  genvar m;

  // Per entry
  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      localparam [N-1:0] GROUP_MASK = {{(N - SIZE) {1'b0}}, {SIZE{1'b1}}} << ((i / SIZE) * SIZE);
      wire [N-1:0] older_cand = cand & older[i*N+:N];
      assign local_win[i]      = cand[i] & ~|(older_cand & GROUP_MASK);
      assign outside_beaten[i] = |(older_cand & ~GROUP_MASK);
    end

    // Per group, winner fields by a one-hot AND-OR
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [SIZE-1:0] member_win = local_win[g*SIZE+:SIZE];

      for (e = 0; e < W; e = e + 1) begin : g_bit
        wire [SIZE-1:0] column;
        for (m = 0; m < SIZE; m = m + 1) begin : g_member
          assign column[m] = field[(g*SIZE+m)*W+e];
        end
        assign group_field[g*W+e] = |(member_win & column);
      end

      assign group_win[g] = |member_win & ~|(member_win & outside_beaten[g*SIZE+:SIZE]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      win_group_reg <= {GROUPS{1'b0}};
    end else begin
      win_group_reg <= group_win & {GROUPS{enable}};
    end
  end

  always @(posedge clk) begin
    win_field_reg <= group_field;
  end

  assign win_group = win_group_reg;
  assign win_field = win_field_reg;

endmodule
