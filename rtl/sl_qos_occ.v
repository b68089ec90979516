// Occupancy of one subchannel queue per requester, with its room and read-cap flags
//
// We count the entries each requester holds in one read or write queue: +1 per grant,
// -1 per free, +1 per entry the scheduler allocated itself. A requester has room when a
// free entry is left beyond the other ports' unused guarantees, or any free entry while
// it is below its own guarantee. The sums behind the room are taken in the cycle before
// the grant reads them and registered per requester, beside the one-bit effect of the
// late grant, so the room is a compare away from the registers. The per-port limits span
// both subchannels and are kept in sl_qos.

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
  localparam [SUM_W-1:0] RESET_PLUS = RESET_SLACK + {{(SUM_W - GW) {1'b0}}, RESET_GUAR};

  integer r;
  integer k;

  // Registered state
  reg [CNT_W-1:0] occ_reg[0:NR-1];
  reg [CNT_W-1:0] total_reg;
  reg [SUM_W-1:0] plus_reg[0:NR-1];
  reg [NR-1:0] lost_reg;
  reg [NR-1:0] reserve_reg;
  reg free_reg;
  reg under_cap_reg;

  // After this cycle's frees and allocations
  reg [CNT_W-1:0] occ_after[0:NR-1];
  reg [CNT_W-1:0] total_after;

  // Guarantees still unused, and the sums behind the room
  reg [GW-1:0] guar;
  reg [GW-1:0] reserve_keep[0:NP-1];
  reg [NP-1:0] reserve_nonzero;
  reg [NP-1:0] reserve_above_one;
  reg [SUM_W-1:0] reserve_sum;
  reg [SUM_W-1:0] capped_sum;
  reg [SUM_W-1:0] plus_keep[0:NR-1];
  reg free_keep;
  reg free_take;
  reg under_keep;
  reg under_take;

  // Grant outcome
  wire grant_any;
  wire grant_reserve;
  wire grant_capped;
  reg [NR-1:0] space_lost;
  reg [NR-1:0] reserve_next;

  // Room from the registers
  reg [SUM_W-1:0] plus_now;
  reg [NR-1:0] space_keep;
  reg [NR-1:0] space_less;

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

  // Unused guarantees and read-cap count, before the grant
  always @* begin
    capped_sum = {SUM_W{1'b0}};
    for (r = 0; r < NP; r = r + 1) begin
      guar = guar_next[r*GW+:GW];
      if (occ_after[r] < {{(CNT_W - GW) {1'b0}}, guar}) begin
        reserve_keep[r] = guar - occ_after[r][GW-1:0];
      end else begin
        reserve_keep[r] = {GW{1'b0}};
      end
      reserve_nonzero[r]   = |reserve_keep[r];
      reserve_above_one[r] = |reserve_keep[r][GW-1:1];
    end
    for (r = 0; r < NR; r = r + 1) begin
      if (capped_next[r]) capped_sum = capped_sum + {{(SUM_W - CNT_W) {1'b0}}, occ_after[r]};
    end
    free_keep  = {1'b0, total_after} < DEPTH_CNT;
    free_take  = {1'b0, total_after} + 1'b1 < DEPTH_CNT;
    under_keep = capped_sum < {{(SUM_W - 7) {1'b0}}, cap_next};
    under_take = capped_sum + 1'b1 < {{(SUM_W - 7) {1'b0}}, cap_next};
  end

  // Free entries beyond the other ports' unused guarantees, signed, one sum per
  // requester so that none waits for another. The scrubber and the copy engine have
  // no guarantee.
  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      reserve_sum = {SUM_W{1'b0}};
      for (k = 0; k < NP; k = k + 1) begin
        if (k != r) reserve_sum = reserve_sum + {{(SUM_W - GW) {1'b0}}, reserve_keep[k]};
      end
      plus_keep[r] = DEPTH_SUM - {{(SUM_W - CNT_W) {1'b0}}, total_after} - reserve_sum;
    end
  end

  // A grant takes one entry off the room of a requester, unless it goes to another
  // port that still had some of its guarantee left
  assign grant_any = |grant;
  assign grant_reserve = |(grant[NP-1:0] & reserve_nonzero);
  assign grant_capped = |(grant & capped_next);

  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      space_lost[r] = grant[r] || (grant_any && !grant_reserve);
    end
    for (r = 0; r < NP; r = r + 1) begin
      reserve_next[r] = grant[r] ? reserve_above_one[r] : reserve_nonzero[r];
    end
    for (r = NP; r < NR; r = r + 1) reserve_next[r] = 1'b0;
  end

  // State update
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < NR; r = r + 1) begin
        occ_reg[r]  <= {CNT_W{1'b0}};
        plus_reg[r] <= (r >= NP) ? RESET_SLACK : RESET_PLUS;
      end
      total_reg <= {CNT_W{1'b0}};
      lost_reg <= {NR{1'b0}};
      reserve_reg <= {{(NR - NP) {1'b0}}, {NP{RESET_GUAR != 3'd0}}};
      free_reg <= 1'b1;
      under_cap_reg <= RESET_CAP != 7'd0;
    end else begin
      for (r = 0; r < NR; r = r + 1) begin
        occ_reg[r]  <= grant[r] ? occ_after[r] + 1'b1 : occ_after[r];
        plus_reg[r] <= plus_keep[r];
      end
      total_reg <= grant_any ? total_after + 1'b1 : total_after;
      lost_reg <= space_lost;
      reserve_reg <= reserve_next;
      free_reg <= grant_any ? free_take : free_keep;
      under_cap_reg <= grant_capped ? under_take : under_keep;
    end
  end

  // Room for each requester: above 0 after the grant's entry, or any free entry while
  // below its own guarantee, and held to the read cap where it applies
  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      plus_now = plus_reg[r];
      space_keep[r] = !plus_now[SUM_W-1] && |plus_now;
      space_less[r] = !plus_now[SUM_W-1] && |plus_now[SUM_W-1:1];
      room_ok[r] = (!capped[r] | under_cap_reg) &
          ((lost_reg[r] ? space_less[r] : space_keep[r]) | (reserve_reg[r] & free_reg));
    end
  end

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_occ
      assign occupancy[g*CNT_W+:CNT_W] = occ_reg[g];
    end
  endgenerate

  assign total = total_reg;

endmodule
