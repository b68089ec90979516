// Spare reserve of a row: lender number, reserve row and reserve membership

`include "sl_defs.vh"

module sl_repair_spare (
    input wire [`SL_ROW_W-1:0] row,

    // Only ROW_BITS and RESERVE of the map register matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SL_APB_DATA_W-1:0] cfg_map_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                      reserve_on,
    output reg  [`SL_REP_BANK_W-1:0] spare_idx,
    output wire [     `SL_ROW_W-1:0] spare_row,
    output wire                      in_reserve,
    output reg  [     `SL_ROW_W-1:0] base
);

  localparam SHIFT = `SL_REP_SPARE_SHIFT;

  wire [4:0] row_bits = cfg_map_cfg[`SL_MAP_CFG_ROW_BITS];
  wire [`SL_REP_RESERVE_W-1:0] reserve_field = cfg_map_cfg[`SL_MAP_CFG_RESERVE];

  // Reserve share of the top row bits, 6 and 7 count as 5
  wire [`SL_REP_RESERVE_W-1:0] top_bits = (reserve_field > SHIFT) ? SHIFT : reserve_field;

  assign reserve_on = (top_bits != 0) && (row_bits >= SHIFT) && (row_bits <= `SL_ROW_W);

  // Lender share mask, the low ROW_BITS - 5 bits
  wire [31:0] row_bits_int = {27'd0, row_bits};
  wire [31:0] top_bits_int = {{(32 - `SL_REP_RESERVE_W) {1'b0}}, top_bits};
  reg [`SL_ROW_W-1:0] share_mask;
  integer b;

  always @* begin
    share_mask = {`SL_ROW_W{1'b0}};
    base       = {`SL_ROW_W{1'b0}};
    spare_idx  = {`SL_REP_BANK_W{1'b0}};
    for (b = 0; b < `SL_ROW_W; b = b + 1) begin
      if (b + SHIFT < row_bits_int) share_mask[b] = 1'b1;
      if ((b < row_bits_int) && (b + top_bits_int >= row_bits_int)) base[b] = 1'b1;
    end
    for (b = SHIFT; b <= `SL_ROW_W; b = b + 1) begin
      if (row_bits_int == b) spare_idx = row[b-SHIFT+:SHIFT];
    end
    if (!reserve_on) base = {`SL_ROW_W{1'b0}};
  end

  assign spare_row  = base | (row & share_mask);
  assign in_reserve = reserve_on && ((row & base) == base);

endmodule
