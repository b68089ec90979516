// Age-matrix pick with registered group winners
//
// Every cycle we find the oldest candidate inside each group of entries and
// the one candidate that no other candidate beats, whose group wins. The
// fields of every group's winner and the one-hot winning group are
// registered, so the next cycle only selects among a few groups. The local
// winners are registered as well, one-hot in each group, so that a user can
// select the fields that hold still for a cycle there instead. The enable
// joins the winning group just ahead of its register, so a late choice
// between queues stays off the age compare. With ALT set a second candidate
// vector is picked beside the first, and use_alt chooses between the two
// results at the register for the same reason.

`include "sl_defs.vh"

module sl_sched_age_pick #(
    parameter N      = 64,
    parameter GROUPS = 8,
    parameter W      = 8,
    parameter ALT    = 0
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                enable,
    input  wire [       N-1:0] cand,
    input  wire [       N-1:0] cand_alt,
    input  wire                use_alt,
    input  wire [     N*N-1:0] older,
    input  wire [     N*W-1:0] field,
    output wire [  GROUPS-1:0] win_group,
    output wire [GROUPS*W-1:0] win_field,
    output wire [       N-1:0] win_member
);

  localparam SIZE = N / GROUPS;
  localparam COPIES = (ALT != 0) ? 2 : 1;

  reg  [         GROUPS-1:0] win_group_reg;
  reg  [       GROUPS*W-1:0] win_field_reg;
  reg  [              N-1:0] win_member_reg;

  wire [  COPIES*GROUPS-1:0] copy_win;
  wire [COPIES*GROUPS*W-1:0] copy_field;
  wire [         GROUPS-1:0] group_win;
  wire [       GROUPS*W-1:0] group_field;
  wire [       COPIES*N-1:0] copy_member;
  wire [              N-1:0] group_member;

  genvar c;
  genvar i;
  genvar g;
  genvar e;
  genvar m;

  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      wire [N-1:0] pick_cand = (c == 0) ? cand : cand_alt;
      wire [N-1:0] local_win;
      wire [N-1:0] unbeaten;

      // Per entry, against its group and against every candidate
      for (i = 0; i < N; i = i + 1) begin : g_entry
        localparam [N-1:0] GROUP_MASK = {{(N - SIZE) {1'b0}}, {SIZE{1'b1}}} << ((i / SIZE) * SIZE);
        wire [N-1:0] older_cand = pick_cand & older[i*N+:N];
        assign local_win[i] = pick_cand[i] & ~|(older_cand & GROUP_MASK);
        assign unbeaten[i]  = pick_cand[i] & ~|older_cand;
      end

      assign copy_member[c*N+:N] = local_win;

      // Per group, winner fields by a one-hot AND-OR
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        wire [SIZE-1:0] member_win = local_win[g*SIZE+:SIZE];

        for (e = 0; e < W; e = e + 1) begin : g_bit
          wire [SIZE-1:0] column;
          for (m = 0; m < SIZE; m = m + 1) begin : g_member
            assign column[m] = field[(g*SIZE+m)*W+e];
          end
          assign copy_field[(c*GROUPS+g)*W+e] = |(member_win & column);
        end

        // The order is strict and total over the candidates, so at most one
        // of them is unbeaten, and it is also its group's local winner. Its
        // group is flagged from that test alone rather than from the local
        // winner, which would put the two compares in series.
        assign copy_win[c*GROUPS+g] = |unbeaten[g*SIZE+:SIZE];
      end
    end

    // Choice between the two picks
    if (ALT != 0) begin : g_alt
      assign group_win = use_alt ? copy_win[GROUPS+:GROUPS] : copy_win[0+:GROUPS];
      assign group_field = use_alt ? copy_field[GROUPS*W+:GROUPS*W] : copy_field[0+:GROUPS*W];
      assign group_member = use_alt ? copy_member[N+:N] : copy_member[0+:N];
    end else begin : g_single
      wire unused_alt = &{1'b0, cand_alt, use_alt};
      assign group_win = copy_win;
      assign group_field = copy_field;
      assign group_member = copy_member;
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
    win_field_reg  <= group_field;
    win_member_reg <= group_member;
  end

  assign win_group  = win_group_reg;
  assign win_field  = win_field_reg;
  assign win_member = win_member_reg;

endmodule
