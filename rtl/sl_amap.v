// Address map of one port
//
// One register holds the line request on its way from the port to the arbiter,
// together with its decoded fields, so that the arbiter sees the subchannel and
// bank straight from flops. Each mapped bit picks one line-address bit through
// its select, and the bank-group and bank bits are then XORed with the parity of
// the row under their hash masks. While the controller is disabled the held line
// is decoded again every cycle, so a map written then also reaches it.

`include "sl_defs.vh"

module sl_amap (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,

    // Line requests from the port
    input  wire                       s_req_valid,
    output wire                       s_req_ready,
    input  wire                       s_req_write,
    input  wire [`SL_LINE_ADDR_W-1:0] s_req_addr,
    input  wire [ `SL_RTN_SLOT_W-1:0] s_req_slot,
    input  wire [     `SL_MASK_W-1:0] s_req_mask,
    input  wire [     `SL_LINE_W-1:0] s_req_data,

    // Mapped requests towards the arbiter
    output wire                      m_req_valid,
    input  wire                      m_req_ready,
    output wire                      m_req_write,
    output wire                      m_req_sc,
    output wire [    `SL_BANK_W-1:0] m_req_bank,
    output wire [     `SL_ROW_W-1:0] m_req_row,
    output wire [     `SL_COL_W-1:0] m_req_col,
    output wire [`SL_RTN_SLOT_W-1:0] m_req_slot,
    output wire [    `SL_MASK_W-1:0] m_req_mask,
    output wire [    `SL_LINE_W-1:0] m_req_data,
    output wire                      m_req_oor,
    output wire [`SL_REP_BANK_W-1:0] m_req_spare_idx,
    output wire [     `SL_ROW_W-1:0] m_req_spare_row,

    // Configuration
    // Only ROW_BITS, RANK_EN and RESERVE of the map register concern the decode
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `SL_APB_DATA_W-1:0] cfg_map_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [8*`SL_APB_DATA_W-1:0] cfg_map_sel,
    input wire [5*`SL_APB_DATA_W-1:0] cfg_hash
);

  localparam SEL_FIELD_W = 8;
  localparam ROW_BITS_W = 5;
  localparam LIMIT_W = 7;
  // Line-address bits below this sit under the column, bank, rank and subchannel
  localparam [LIMIT_W-1:0] BASE_LINE_BITS = 13;
  localparam HASH_BG0 = 0;
  localparam HASH_BA0 = 3;

  reg                           valid_reg;
  reg                           write_reg;
  reg     [`SL_LINE_ADDR_W-1:0] addr_reg;
  reg     [ `SL_RTN_SLOT_W-1:0] slot_reg;
  reg     [     `SL_MASK_W-1:0] mask_reg;
  reg     [     `SL_LINE_W-1:0] data_reg;
  reg                           sc_reg;
  reg     [     `SL_BANK_W-1:0] bank_reg;
  reg     [      `SL_ROW_W-1:0] row_reg;
  reg     [      `SL_COL_W-1:0] col_reg;
  reg                           oor_reg;
  reg     [ `SL_REP_BANK_W-1:0] spare_idx_reg;
  reg     [      `SL_ROW_W-1:0] spare_row_reg;

  wire                          load;
  wire                          redecode;
  wire                          decode_load;
  wire    [`SL_LINE_ADDR_W-1:0] decode_addr;

  wire    [     ROW_BITS_W-1:0] row_bits;
  wire                          rank_en;
  wire    [        LIMIT_W-1:0] oor_limit;

  reg     [`SL_MAP_NUM_SEL-1:0] picked;
  reg     [      `SL_ROW_W-1:0] row;
  reg     [       `SL_BG_W-1:0] bg;
  reg     [       `SL_BA_W-1:0] ba;
  reg     [      `SL_COL_W-1:0] col;
  reg                           rank;
  reg                           oor;
  wire                          in_reserve;
  wire                          reserve_on;
  wire    [      `SL_ROW_W-1:0] reserve_base;
  wire    [ `SL_REP_BANK_W-1:0] spare_idx;
  wire    [      `SL_ROW_W-1:0] spare_row;

  integer                       i;

  // Request register. A held line is taken without a new one in its place while
  // the controller is disabled, because the decoder then serves the held line.
  assign load        = s_req_valid && s_req_ready;
  assign s_req_ready = rst_n && (!valid_reg || (m_req_ready && ctrl_enable));

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else if (s_req_ready) begin
      valid_reg <= s_req_valid;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      write_reg <= s_req_write;
      addr_reg  <= s_req_addr;
      slot_reg  <= s_req_slot;
      mask_reg  <= s_req_mask;
      data_reg  <= s_req_data;
    end
  end

  // Decoder input. The select does not wait for the grant: with the controller
  // enabled the map is fixed, so only a new line needs decoding.
  assign redecode    = valid_reg && !ctrl_enable;
  assign decode_addr = redecode ? addr_reg : s_req_addr;

  // The decoded fields load on the ready alone, so the late grant reaches
  // about 70 flops here rather than the whole request. Without a line they
  // load whatever the port drives, which nothing reads while valid_reg is 0.
  assign decode_load = s_req_ready || redecode;

  always @(posedge clk) begin
    if (decode_load) begin
      sc_reg <= picked[`SL_MAP_SEL_SC];
      bank_reg <= {rank, bg, ba};
      row_reg <= row;
      col_reg <= col;
      oor_reg <= oor | in_reserve;
      spare_idx_reg <= spare_idx;
      spare_row_reg <= spare_row;
    end
  end

  // Bit selection
  assign row_bits  = cfg_map_cfg[`SL_MAP_CFG_ROW_BITS];
  assign rank_en   = cfg_map_cfg[`SL_MAP_CFG_RANK_EN];
  assign oor_limit = BASE_LINE_BITS + {{(LIMIT_W - 1) {1'b0}}, rank_en} + {2'b00, row_bits};

  always @(*) begin
    for (i = 0; i < `SL_MAP_NUM_SEL; i = i + 1) begin
      picked[i] = select_bit(decode_addr, cfg_map_sel[i*SEL_FIELD_W+:`SL_MAP_SEL_W]);
    end
  end

  // Mapped fields and hashing
  always @(*) begin
    for (i = 0; i < `SL_ROW_W; i = i + 1) begin
      row[i] = picked[`SL_MAP_SEL_ROW0+i] && ($unsigned(i) < row_bits);
    end
    for (i = 0; i < `SL_COL_W; i = i + 1) begin
      col[i] = picked[`SL_MAP_SEL_COL0+i];
    end
    for (i = 0; i < `SL_BG_W; i = i + 1) begin
      bg[i] = picked[`SL_MAP_SEL_BG0+i] ^
          (^(row & cfg_hash[(HASH_BG0+i)*`SL_APB_DATA_W+:`SL_HASH_W]));
    end
    for (i = 0; i < `SL_BA_W; i = i + 1) begin
      ba[i] = picked[`SL_MAP_SEL_BA0+i] ^
          (^(row & cfg_hash[(HASH_BA0+i)*`SL_APB_DATA_W+:`SL_HASH_W]));
    end
    rank = picked[`SL_MAP_SEL_RANK] && rank_en;
  end

  // Out of range
  always @(*) begin
    oor = 1'b0;
    for (i = 0; i < `SL_LINE_ADDR_W; i = i + 1) begin
      if (decode_addr[i] && ($unsigned(i) >= oor_limit)) begin
        oor = 1'b1;
      end
    end
  end

  // Spare reserve: a row in it is out of range like any other
  sl_repair_spare u_spare (
      .row        (row),
      .cfg_map_cfg(cfg_map_cfg),
      .reserve_on (reserve_on),
      .spare_idx  (spare_idx),
      .spare_row  (spare_row),
      .in_reserve (in_reserve),
      .base       (reserve_base)
  );

  function select_bit;
    input [`SL_LINE_ADDR_W-1:0] addr;
    input [`SL_MAP_SEL_W-1:0] sel;
    begin
      select_bit = (sel < `SL_LINE_ADDR_W) ? addr[sel] : 1'b0;
    end
  endfunction

  assign m_req_valid = valid_reg && rst_n;
  assign m_req_write = write_reg;
  assign m_req_sc    = sc_reg;
  assign m_req_bank  = bank_reg;
  assign m_req_row   = row_reg;
  assign m_req_col   = col_reg;
  assign m_req_slot  = slot_reg;
  assign m_req_mask  = mask_reg;
  assign m_req_data  = data_reg;
  assign m_req_oor   = oor_reg;
  assign m_req_spare_idx = spare_idx_reg;
  assign m_req_spare_row = spare_row_reg;

  // The reserve base and its enable are folded into in_reserve already
  wire unused_spare = &{1'b0, reserve_on, reserve_base};

endmodule
