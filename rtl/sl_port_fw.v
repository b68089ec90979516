// Firewall windows and range check of one port
//
// The working set of four windows is copied from the shadow registers in the
// cycle of a commit, in which the port accepts no AR or AW. Each direction asks
// whether the pages of its lowest and highest byte fall in one enabled window
// and whether the highest byte lies below the mapped range and outside the
// spare reserve. The reserve's row bits select address bits of 12 and up, so a
// burst, which never crosses a 4 KB page, lies wholly inside or outside it.

`include "sl_defs.vh"

module sl_port_fw (
    input wire clk,
    input wire rst_n,

    // Shadow windows and commit
    input wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_base,
    input wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_limit,
    // Only ROW_BITS, RANK_EN and RESERVE of the map register and the row selects
    // set the range
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `SL_APB_DATA_W-1:0] cfg_map_cfg,
    input wire [ 8*`SL_APB_DATA_W-1:0] cfg_map_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                         commit,

    // Read burst check
    input  wire [`SL_FW_PAGE_W-1:0] rd_lo_page,
    input  wire [ `SL_AXI_ADDR_W:0] rd_hi_addr,
    output wire                     rd_legal,

    // Write burst check
    input  wire [`SL_FW_PAGE_W-1:0] wr_lo_page,
    input  wire [ `SL_AXI_ADDR_W:0] wr_hi_addr,
    output wire                     wr_legal
);

  localparam PAGE_LSB = 12;
  localparam HI_W = `SL_AXI_ADDR_W + 1;
  localparam RB_W = 6;
  // Range bits without rank and row: line offset, subchannel, bank group, bank, column
  localparam [RB_W-1:0] BASE_RANGE_BITS = 19;
  localparam [31:0] BASE0_RESET = `SL_FW_BASE0_RESET;
  localparam [31:0] LIMIT0_RESET = `SL_FW_LIMIT0_RESET;

  reg     [    `SL_FW_PAGE_W-1:0] base_reg         [0:`SL_FW_WINDOWS-1];
  reg     [    `SL_FW_PAGE_W-1:0] limit_reg        [0:`SL_FW_WINDOWS-1];
  reg     [   `SL_FW_WINDOWS-1:0] re_reg;
  reg     [   `SL_FW_WINDOWS-1:0] we_reg;
  reg     [             HI_W-1:0] range_mask_reg;
  reg     [             HI_W-1:0] reserve_mask_reg;
  reg                             reserve_on_reg;

  wire    [             RB_W-1:0] range_bits;
  wire    [                  4:0] row_bits;
  wire    [`SL_REP_RESERVE_W-1:0] reserve_field;
  wire    [`SL_REP_RESERVE_W-1:0] top_bits;
  reg     [             HI_W-1:0] reserve_mask;
  reg                             reserve_on;
  reg     [    `SL_MAP_SEL_W-1:0] row_sel;
  wire                            rd_reserve;
  wire                            wr_reserve;
  reg     [   `SL_FW_WINDOWS-1:0] rd_hit;
  reg     [   `SL_FW_WINDOWS-1:0] wr_hit;

  integer                         w;
  integer                         b;
  integer                         i;

  // Working set
  always @(posedge clk) begin
    if (!rst_n) begin
      for (w = 0; w < `SL_FW_WINDOWS; w = w + 1) begin
        base_reg[w]  <= (w == 0) ? BASE0_RESET[`SL_FW_BASE_PAGE] : {`SL_FW_PAGE_W{1'b0}};
        limit_reg[w] <= (w == 0) ? LIMIT0_RESET[`SL_FW_LIMIT_PAGE] : {`SL_FW_PAGE_W{1'b0}};
      end
      re_reg <= {{(`SL_FW_WINDOWS - 1) {1'b0}}, BASE0_RESET[`SL_FW_BASE_RE]};
      we_reg <= {{(`SL_FW_WINDOWS - 1) {1'b0}}, BASE0_RESET[`SL_FW_BASE_WE]};
    end else if (commit) begin
      for (w = 0; w < `SL_FW_WINDOWS; w = w + 1) begin
        base_reg[w]  <= cfg_fw_base[w*32+:`SL_FW_PAGE_W];
        limit_reg[w] <= cfg_fw_limit[w*32+:`SL_FW_PAGE_W];
        re_reg[w]    <= cfg_fw_base[w*32+`SL_FW_BASE_RE];
        we_reg[w]    <= cfg_fw_base[w*32+`SL_FW_BASE_WE];
      end
    end
  end

  // Range: every address bit at or above RANGE_BITS must be clear
  assign range_bits = BASE_RANGE_BITS + {{(RB_W - 1) {1'b0}}, cfg_map_cfg[`SL_MAP_CFG_RANK_EN]} +
      {1'b0, cfg_map_cfg[`SL_MAP_CFG_ROW_BITS]};

  always @(posedge clk) begin
    for (b = 0; b < HI_W; b = b + 1) begin
      range_mask_reg[b] <= ($unsigned(b) >= range_bits);
    end
  end

  // Spare reserve: the top RESERVE row bits (more than 5 count as 5) all 1. Each
  // of them names an address bit through its row select, 6 above its line bit.
  // A select beyond the line address gives a row bit that is always 0, so then
  // no burst lies in the reserve.
  assign row_bits = cfg_map_cfg[`SL_MAP_CFG_ROW_BITS];
  assign reserve_field = cfg_map_cfg[`SL_MAP_CFG_RESERVE];
  assign top_bits = (reserve_field > 3'd5) ? 3'd5 : reserve_field;

  always @(*) begin
    reserve_mask = {HI_W{1'b0}};
    reserve_on   = (top_bits != 3'd0) && (row_bits >= 5'd5) && (row_bits <= 5'd18);
    for (i = 0; i < `SL_ROW_W; i = i + 1) begin
      row_sel = cfg_map_sel[(`SL_MAP_SEL_ROW0+i)*8+:`SL_MAP_SEL_W];
      if (($unsigned(
              i
          ) < row_bits) && ($unsigned(
              i
          ) + {29'd0, top_bits} >= {27'd0, row_bits})) begin
        if (row_sel < `SL_LINE_ADDR_W) begin
          reserve_mask[row_sel+`SL_LINE_OFS_W] = 1'b1;
        end else begin
          reserve_on = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    reserve_mask_reg <= reserve_mask;
    reserve_on_reg   <= reserve_on;
  end

  assign rd_reserve = reserve_on_reg && ((rd_hi_addr & reserve_mask_reg) == reserve_mask_reg);
  assign wr_reserve = reserve_on_reg && ((wr_hi_addr & reserve_mask_reg) == reserve_mask_reg);

  // Window compares
  always @(*) begin
    for (w = 0; w < `SL_FW_WINDOWS; w = w + 1) begin
      rd_hit[w] = re_reg[w] && (base_reg[w] <= rd_lo_page) &&
          (rd_hi_addr[PAGE_LSB+:`SL_FW_PAGE_W] <= limit_reg[w]);
      wr_hit[w] = we_reg[w] && (base_reg[w] <= wr_lo_page) &&
          (wr_hi_addr[PAGE_LSB+:`SL_FW_PAGE_W] <= limit_reg[w]);
    end
  end

  assign rd_legal = (|rd_hit) && !(|(rd_hi_addr & range_mask_reg)) && !rd_reserve;
  assign wr_legal = (|wr_hit) && !(|(wr_hi_addr & range_mask_reg)) && !wr_reserve;

endmodule
