// Unit testbench of the address map: random permutation maps against a model
`timescale 1ns / 1ps

`include "sl_defs.vh"

module tb_sl_amap;

  localparam MAPS = 40;
  localparam REQS_PER_MAP = 400;
  localparam WATCHDOG = 400000;

  reg                         clk;
  reg                         rst_n;
  reg                         ctrl_enable;

  reg                         s_req_valid;
  wire                        s_req_ready;
  reg                         s_req_write;
  reg  [ `SL_LINE_ADDR_W-1:0] s_req_addr;
  reg  [  `SL_RTN_SLOT_W-1:0] s_req_slot;
  reg  [      `SL_MASK_W-1:0] s_req_mask;
  reg  [      `SL_LINE_W-1:0] s_req_data;

  wire                        m_req_valid;
  reg                         m_req_ready;
  wire                        m_req_write;
  wire                        m_req_sc;
  wire [      `SL_BANK_W-1:0] m_req_bank;
  wire [       `SL_ROW_W-1:0] m_req_row;
  wire [       `SL_COL_W-1:0] m_req_col;
  wire [  `SL_RTN_SLOT_W-1:0] m_req_slot;
  wire [      `SL_MASK_W-1:0] m_req_mask;
  wire [      `SL_LINE_W-1:0] m_req_data;
  wire                        m_req_oor;
  wire [  `SL_REP_BANK_W-1:0] m_req_spare_idx;
  wire [       `SL_ROW_W-1:0] m_req_spare_row;

  reg  [  `SL_APB_DATA_W-1:0] cfg_map_cfg;
  reg  [`SL_APB_DATA_W*8-1:0] cfg_map_sel;
  reg  [`SL_APB_DATA_W*5-1:0] cfg_hash;

  sl_amap dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_write    (s_req_write),
      .s_req_addr     (s_req_addr),
      .s_req_slot     (s_req_slot),
      .s_req_mask     (s_req_mask),
      .s_req_data     (s_req_data),
      .m_req_valid    (m_req_valid),
      .m_req_ready    (m_req_ready),
      .m_req_write    (m_req_write),
      .m_req_sc       (m_req_sc),
      .m_req_bank     (m_req_bank),
      .m_req_row      (m_req_row),
      .m_req_col      (m_req_col),
      .m_req_slot     (m_req_slot),
      .m_req_mask     (m_req_mask),
      .m_req_data     (m_req_data),
      .m_req_oor      (m_req_oor),
      .m_req_spare_idx(m_req_spare_idx),
      .m_req_spare_row(m_req_spare_row),
      .cfg_map_cfg    (cfg_map_cfg),
      .cfg_map_sel    (cfg_map_sel),
      .cfg_hash       (cfg_hash)
  );

  // Model state: one select per mapped bit, row bits, rank enable, hash masks
  int unsigned sel[32];
  int unsigned row_bits;
  bit rank_en;
  bit [17:0] hash[5];
  bit use_hash;
  bit send_oor;
  // Spare reserve field, drawn per map with +reserve
  bit use_reserve;
  int unsigned reserve;
  int unsigned reserve_lines;

  typedef struct {
    bit                       write;
    bit [`SL_LINE_ADDR_W-1:0] addr;
    bit [`SL_RTN_SLOT_W-1:0]  slot;
    bit [`SL_MASK_W-1:0]      mask;
    bit [`SL_LINE_W-1:0]      data;
  } req_t;

  req_t sent[$];

  // Ready as sampled at the last clock edge
  reg s_req_ready_q;
  always @(posedge clk) s_req_ready_q <= s_req_ready;

  `include "sl_unit_report.svh"

  always #5 clk = !clk;

  // Random map: the used selects are a permutation of the low line-address bits
  task automatic new_map();
    int unsigned used;
    int unsigned perm [];
    int unsigned order[$ ];
    row_bits = $urandom_range(18, 0);
    rank_en  = $urandom_range(1, 0);
    used     = 13 + rank_en + row_bits;
    perm     = new[used];
    for (int i = 0; i < used; i++) perm[i] = i;
    perm.shuffle();
    // Order of the used selects: SC, RANK if enabled, BG, BA, COL, ROW below row_bits
    order.delete();
    order.push_back(`SL_MAP_SEL_SC);
    if (rank_en) order.push_back(`SL_MAP_SEL_RANK);
    for (int i = 0; i < 12; i++) order.push_back(`SL_MAP_SEL_BG0 + i);
    for (int i = 0; i < row_bits; i++) order.push_back(`SL_MAP_SEL_ROW0 + i);
    for (int i = 0; i < 32; i++) sel[i] = $urandom_range(63, 0);
    foreach (order[k]) sel[order[k]] = perm[k];
    for (int i = 0; i < 5; i++) hash[i] = use_hash ? 18'($urandom) : '0;
    cfg_map_cfg = '0;
    cfg_map_cfg[`SL_MAP_CFG_ROW_BITS] = row_bits[4:0];
    cfg_map_cfg[`SL_MAP_CFG_RANK_EN] = rank_en;
    reserve = use_reserve ? $urandom_range(7, 0) : 0;
    cfg_map_cfg[`SL_MAP_CFG_RESERVE] = 3'(reserve);
    // Stray bits outside the fields must not matter
    cfg_map_cfg[31:24] = 8'($urandom);
    for (int i = 0; i < 32; i++) begin
      cfg_map_sel[i*8+:8] = {2'($urandom), sel[i][5:0]};
    end
    for (int i = 0; i < 5; i++) cfg_hash[i*32+:32] = {14'($urandom), hash[i]};
  endtask

  function automatic bit parity_row(input bit [17:0] row, input bit [17:0] mask);
    return ^(row & mask);
  endfunction

  // Reference decode
  function automatic void model(input bit [`SL_LINE_ADDR_W-1:0] addr, output bit sc,
                                output bit [5:0] bank, output bit [17:0] row, output bit [6:0] col,
                                output bit oor);
    bit [2:0] bg;
    bit [1:0] ba;
    bit rank;
    row = '0;
    for (int i = 0; i < 18; i++) if (i < row_bits) row[i] = addr[sel[`SL_MAP_SEL_ROW0+i]];
    sc   = addr[sel[`SL_MAP_SEL_SC]];
    rank = rank_en ? addr[sel[`SL_MAP_SEL_RANK]] : 1'b0;
    for (int i = 0; i < 3; i++) bg[i] = addr[sel[`SL_MAP_SEL_BG0+i]] ^ parity_row(row, hash[i]);
    for (int i = 0; i < 2; i++) ba[i] = addr[sel[`SL_MAP_SEL_BA0+i]] ^ parity_row(row, hash[3+i]);
    for (int i = 0; i < 7; i++) col[i] = addr[sel[`SL_MAP_SEL_COL0+i]];
    bank = {rank, bg, ba};
    oor  = (addr >> (13 + rank_en + row_bits)) != 0 || in_reserve(row);
  endfunction

  // The reserve is the top 2^(ROW_BITS - RESERVE) rows of a bank, RESERVE above 5
  // counting as 5, and only with ROW_BITS 5 to 18
  function automatic int unsigned reserve_rows();
    if (reserve == 0 || row_bits < 5) return 0;
    return 1 << (row_bits - ((reserve > 5) ? 5 : reserve));
  endfunction

  function automatic bit in_reserve(input bit [17:0] row);
    return reserve_rows() != 0 && row >= (1 << row_bits) - reserve_rows();
  endfunction

  // Lender index and the row a line takes in a lender's reserve
  function automatic void spare_of(input bit [17:0] row, output bit [4:0] idx,
                                   output bit [17:0] spare_row);
    idx = 5'(row >> (row_bits - 5));
    spare_row = 18'((1 << row_bits) - reserve_rows()) | (row & 18'((1 << (row_bits - 5)) - 1));
  endfunction

  // Inverse: rebuild the line address from the fields, so the map is one to one
  function automatic bit [`SL_LINE_ADDR_W-1:0] unmap(input bit sc, input bit [5:0] bank,
                                                     input bit [17:0] row, input bit [6:0] col);
    bit [`SL_LINE_ADDR_W-1:0] addr;
    addr = '0;
    addr[sel[`SL_MAP_SEL_SC]] = sc;
    if (rank_en) addr[sel[`SL_MAP_SEL_RANK]] = bank[5];
    for (int i = 0; i < 3; i++) addr[sel[`SL_MAP_SEL_BG0+i]] = bank[2+i] ^ parity_row(row, hash[i]);
    for (int i = 0; i < 2; i++) addr[sel[`SL_MAP_SEL_BA0+i]] = bank[i] ^ parity_row(row, hash[3+i]);
    for (int i = 0; i < 7; i++) addr[sel[`SL_MAP_SEL_COL0+i]] = col[i];
    for (int i = 0; i < 18; i++) if (i < row_bits) addr[sel[`SL_MAP_SEL_ROW0+i]] = row[i];
    return addr;
  endfunction

  function automatic bit [`SL_LINE_ADDR_W-1:0] random_addr();
    bit [`SL_LINE_ADDR_W-1:0] addr;
    int unsigned width;
    width = 13 + rank_en + row_bits;
    addr  = {$urandom, $urandom};
    if (send_oor && $urandom_range(3, 0) == 0) begin
      // Out of range: keep one random bit at or above the range
      addr = addr & ((64'd1 << width) - 1);
      addr[$urandom_range(`SL_LINE_ADDR_W-1, width)] = 1'b1;
    end else begin
      addr = addr & ((64'd1 << width) - 1);
    end
    return addr;
  endfunction

  // Output monitor
  always @(posedge clk) begin
    if (rst_n && m_req_valid && m_req_ready) begin
      req_t exp;
      bit e_sc, e_oor;
      bit [ 5:0] e_bank;
      bit [17:0] e_row;
      bit [ 6:0] e_col;
      if (sent.size() == 0) begin
        fail("request out of nowhere");
      end else begin
        exp = sent.pop_front();
        model(exp.addr, e_sc, e_bank, e_row, e_col, e_oor);
        checks++;
        if ({m_req_write, m_req_slot, m_req_mask, m_req_data} !== {exp.write, exp.slot, exp.mask, exp.data})
          fail($sformatf("payload mismatch for line %h", exp.addr));
        if (m_req_oor !== e_oor)
          fail($sformatf("oor %b, expected %b, line %h", m_req_oor, e_oor, exp.addr));
        if (!e_oor) begin
          if ({m_req_sc, m_req_bank, m_req_row, m_req_col} !== {e_sc, e_bank, e_row, e_col})
            fail($sformatf(
                 "line %h mapped to sc %b bank %h row %h col %h, expected %b %h %h %h",
                 exp.addr,
                 m_req_sc,
                 m_req_bank,
                 m_req_row,
                 m_req_col,
                 e_sc,
                 e_bank,
                 e_row,
                 e_col
                 ));
          if (unmap(m_req_sc, m_req_bank, m_req_row, m_req_col) !== exp.addr)
            fail($sformatf("line %h does not map back", exp.addr));
          checks++;
          if (reserve_rows() != 0) begin
            bit [ 4:0] e_idx;
            bit [17:0] e_spare_row;
            spare_of(e_row, e_idx, e_spare_row);
            checks++;
            reserve_lines++;
            if ({m_req_spare_idx, m_req_spare_row} !== {e_idx, e_spare_row})
              fail($sformatf(
                   "row %h: spare index %0d row %h, expected %0d %h",
                   e_row,
                   m_req_spare_idx,
                   m_req_spare_row,
                   e_idx,
                   e_spare_row
                   ));
          end
        end
      end
    end
  end

  // Drive one map's worth of traffic with random back-pressure
  task automatic run_map(input int unsigned ready_pct, input int unsigned valid_pct);
    int unsigned n;
    int unsigned streak;
    int unsigned taken;
    n = 0;
    taken = 0;
    while (n < REQS_PER_MAP) begin
      @(negedge clk);
      m_req_ready = ($urandom_range(99, 0) < ready_pct);
      if (!s_req_valid || s_req_ready_q) begin
        // Previous request taken at the last edge
        if ($urandom_range(99, 0) < valid_pct) begin
          s_req_valid = 1'b1;
          s_req_write = $urandom_range(1, 0);
          s_req_addr  = random_addr();
          s_req_slot  = 6'($urandom);
          s_req_mask  = {$urandom, $urandom};
          for (int i = 0; i < 16; i++) s_req_data[i*32+:32] = $urandom;
        end else begin
          s_req_valid = 1'b0;
        end
      end
      @(posedge clk);
      #1;
      if (s_req_valid && s_req_ready_q) begin
        sent.push_back('{s_req_write, s_req_addr, s_req_slot, s_req_mask, s_req_data});
        n++;
      end
    end
    @(negedge clk);
    s_req_valid = 1'b0;
    m_req_ready = 1'b1;
    while (sent.size() != 0) @(negedge clk);
  endtask

  // A map written while the controller is disabled must reach the line held in
  // the map register. The monitor checks it against the new map.
  task automatic run_held_remap();
    @(negedge clk);
    m_req_ready = 1'b0;
    s_req_valid = 1'b1;
    s_req_write = $urandom_range(1, 0);
    // Without +amap_oor_ok the line must stay in range of every map
    s_req_addr  = send_oor ? random_addr() : random_addr() & 34'h1FFF;
    s_req_slot  = 6'($urandom);
    s_req_mask  = {$urandom, $urandom};
    for (int i = 0; i < 16; i++) s_req_data[i*32+:32] = $urandom;
    @(posedge clk);
    #1;
    if (!s_req_ready_q) fail("empty map register not ready");
    sent.push_back('{s_req_write, s_req_addr, s_req_slot, s_req_mask, s_req_data});
    @(negedge clk);
    s_req_valid = 1'b0;
    ctrl_enable = 1'b0;
    // A register write takes two cycles, so the map changes at the earliest
    // one cycle after the disable and the enable comes two cycles after it
    @(negedge clk);
    new_map();
    repeat (2) @(negedge clk);
    ctrl_enable = 1'b1;
    repeat ($urandom_range(3, 0)) @(negedge clk);
    m_req_ready = 1'b1;
    while (sent.size() != 0) @(negedge clk);
  endtask

  // Full rate: one request every cycle with the arbiter always ready
  task automatic run_full_rate();
    @(negedge clk);
    m_req_ready = 1'b1;
    s_req_valid = 1'b1;
    for (int c = 0; c < 100; c++) begin
      s_req_write = 1'b0;
      s_req_addr  = random_addr();
      s_req_slot  = 6'(c);
      s_req_mask  = '0;
      s_req_data  = '0;
      if (!s_req_ready) fail("map not ready at full rate");
      @(posedge clk);
      sent.push_back('{s_req_write, s_req_addr, s_req_slot, s_req_mask, s_req_data});
      @(negedge clk);
    end
    s_req_valid = 1'b0;
    while (sent.size() != 0) @(negedge clk);
    checks++;
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    s_req_valid = 1'b0;
    s_req_write = 1'b0;
    s_req_addr = '0;
    s_req_slot = '0;
    s_req_mask = '0;
    s_req_data = '0;
    m_req_ready = 1'b0;
    ctrl_enable = 1'b0;
    use_hash = $test$plusargs("hash");
    send_oor = $test$plusargs("amap_oor_ok");
    use_reserve = $test$plusargs("reserve");
    reserve_lines = 0;
    new_map();
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (s_req_ready !== 1'b0 || m_req_valid !== 1'b0) fail("ready or valid in reset");
    end
    rst_n = 1'b1;
    for (int m = 0; m < MAPS; m++) begin
      @(negedge clk);
      ctrl_enable = 1'b0;
      @(negedge clk);
      new_map();
      repeat (2) @(negedge clk);
      ctrl_enable = 1'b1;
      run_map($urandom_range(100, 20), $urandom_range(100, 30));
      run_held_remap();
    end
    run_full_rate();
    if (use_reserve && reserve_lines == 0) fail("no line checked with a reserve");
    finish_test();
  end

  initial watchdog(WATCHDOG);

endmodule
