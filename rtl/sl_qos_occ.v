// Occupancy of one subchannel queue per requester, with its room and read-cap flags
//
// We count the entries each requester holds in one read or write queue: +1 per grant,
// -1 per free, +1 per entry the scheduler allocated itself. The flags the grant reads
// (room left after the other ports' unused guarantees, best-effort read cap) come from
// registers, and their next values are prepared for both outcomes of the grant so that
// the late grant only selects one of them. The per-port limits span both subchannels and
// are kept in sl_qos.

`include "sl_defs.vh"

module sl_qos_occ #(
    parameter       DEPTH      = 64,
    parameter       CNT_W      = 7,
    parameter       NUM_FREE   = 2,
    parameter [2:0] RESET_GUAR = 3'd2,
    parameter [6:0] RESET_CAP  = 7'd48
) (
    input wire clk,
    input wire rst_n,

    // Scheduler releases and own allocations
    input wire [           NUM_FREE-1:0] s_free_valid,
    input wire [NUM_FREE*`SL_PORT_W-1:0] s_free_port,
    input wire                           s_alloc_valid,
    input wire [         `SL_PORT_W-1:0] s_alloc_port,

    // This cycle's grant into this queue, one-hot over requesters
    input wire [`SL_NUM_REQ-1:0] grant,

    // Settings in force in the next cycle
    input wire [`SL_NUM_PORTS*`SL_GUAR_W-1:0] guar_next,
    input wire [             `SL_NUM_REQ-1:0] capped_next,
    input wire [                         6:0] cap_next,

    // Requesters held to the best-effort read cap now
    input wire [`SL_NUM_REQ-1:0] capped,

    output reg  [      `SL_NUM_REQ-1:0] room_ok,
    output wire [`SL_NUM_REQ*CNT_W-1:0] occupancy,
    output wire [            CNT_W-1:0] total
);

  localparam SUM_W = CNT_W + 3;
  localparam NP = `SL_NUM_PORTS;
  localparam NR = `SL_NUM_REQ;
  localparam GW = `SL_GUAR_W;
  localparam [SUM_W-1:0] DEPTH_SUM = DEPTH;
  localparam [CNT_W:0] DEPTH_CNT = DEPTH;
  localparam [SUM_W-1:0] RESET_SLACK = DEPTH - NP * RESET_GUAR;

  integer             r;
  integer             k;

  // Registered state
  reg     [CNT_W-1:0] occ_reg         [0:NR-1];
  reg     [   GW-1:0] reserve_reg     [0:NP-1];
  reg     [CNT_W-1:0] total_reg;
  reg     [SUM_W-1:0] slack_reg;
  reg                 free_reg;
  reg                 under_cap_reg;

  // After this cycle's frees and allocations
  reg     [CNT_W-1:0] occ_after       [0:NR-1];
  reg     [CNT_W-1:0] total_after;

  // Flags for both grant outcomes
  reg     [   GW-1:0] reserve_keep    [0:NP-1];
  reg     [   GW-1:0] reserve_take    [0:NP-1];
  reg     [   NP-1:0] reserve_nonzero;
  reg     [SUM_W-1:0] reserve_sum;
  reg     [SUM_W-1:0] capped_sum;
  reg     [SUM_W-1:0] slack_keep;

  reg     [   GW-1:0] guar;
  reg     [SUM_W-1:0] slack_plus;

  wire                grant_any;
  wire                grant_reserve;
  wire                grant_capped;

  // Frees and allocations
  always @* begin
    total_after = total_reg;
    if (s_alloc_valid) total_after = total_after + 1'b1;
    for (k = 0; k < NUM_FREE; k = k + 1) begin
      if (s_free_valid[k]) total_after = total_after - 1'b1;
    end
    for (r = 0; r < NR; r = r + 1) begin
      occ_after[r] = occ_reg[r];
      if (s_alloc_valid && s_alloc_port == r[`SL_PORT_W-1:0]) occ_after[r] = occ_after[r] + 1'b1;
      for (k = 0; k < NUM_FREE; k = k + 1) begin
        if (s_free_valid[k] && s_free_port[k*`SL_PORT_W+:`SL_PORT_W] == r[`SL_PORT_W-1:0]) begin
          occ_after[r] = occ_after[r] - 1'b1;
        end
      end
    end
  end

  // Reserve and cap for both grant outcomes
  always @* begin
    reserve_sum = {SUM_W{1'b0}};
    capped_sum  = {SUM_W{1'b0}};
    for (r = 0; r < NP; r = r + 1) begin
      guar = guar_next[r*GW+:GW];
      if (occ_after[r] < {{(CNT_W - GW) {1'b0}}, guar}) begin
        reserve_keep[r] = guar - occ_after[r][GW-1:0];
      end else begin
        reserve_keep[r] = {GW{1'b0}};
      end
      reserve_nonzero[r] = |reserve_keep[r];
      reserve_take[r] = reserve_nonzero[r] ? reserve_keep[r] - 1'b1 : {GW{1'b0}};
      reserve_sum = reserve_sum + {{(SUM_W - GW) {1'b0}}, reserve_keep[r]};
    end
    for (r = 0; r < NR; r = r + 1) begin
      if (capped_next[r]) capped_sum = capped_sum + {{(SUM_W - CNT_W) {1'b0}}, occ_after[r]};
    end
    slack_keep = DEPTH_SUM - {{(SUM_W - CNT_W) {1'b0}}, total_after} - reserve_sum;
  end

  assign grant_any = |grant;
  assign grant_reserve = |(grant[NP-1:0] & reserve_nonzero);
  assign grant_capped = |(grant & capped_next);

  // State update
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < NR; r = r + 1) occ_reg[r] <= {CNT_W{1'b0}};
      for (r = 0; r < NP; r = r + 1) reserve_reg[r] <= RESET_GUAR;
      total_reg <= {CNT_W{1'b0}};
      slack_reg <= RESET_SLACK;
      free_reg <= 1'b1;
      under_cap_reg <= RESET_CAP != 7'd0;
    end else begin
      for (r = 0; r < NR; r = r + 1) occ_reg[r] <= occ_after[r] + {{(CNT_W - 1) {1'b0}}, grant[r]};
      for (r = 0; r < NP; r = r + 1) reserve_reg[r] <= grant[r] ? reserve_take[r] : reserve_keep[r];
      total_reg <= total_after + {{(CNT_W - 1) {1'b0}}, grant_any};
      slack_reg <= slack_keep - {{(SUM_W - 1) {1'b0}}, grant_any & ~grant_reserve};
      if (grant_any) begin
        free_reg <= {1'b0, total_after} + 1'b1 < DEPTH_CNT;
      end else begin
        free_reg <= {1'b0, total_after} < DEPTH_CNT;
      end
      if (grant_capped) begin
        under_cap_reg <= capped_sum + 1'b1 < {{(SUM_W - 7) {1'b0}}, cap_next};
      end else begin
        under_cap_reg <= capped_sum < {{(SUM_W - 7) {1'b0}}, cap_next};
      end
    end
  end

  // Room for each requester: a free entry beyond the other ports' unused guarantees,
  // or any free entry while below its own guarantee
  always @* begin
    for (r = 0; r < NP; r = r + 1) begin
      slack_plus = slack_reg + {{(SUM_W - GW) {1'b0}}, reserve_reg[r]};
      room_ok[r] = (!capped[r] | under_cap_reg) &
          ((!slack_plus[SUM_W-1] && |slack_plus) || (|reserve_reg[r] && free_reg));
    end
    room_ok[NR-1] = (!capped[NR-1] | under_cap_reg) & !slack_reg[SUM_W-1] & |slack_reg;
  end

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_occ
      assign occupancy[g*CNT_W+:CNT_W] = occ_reg[g];
    end
  endgenerate

  assign total = total_reg;

endmodule
