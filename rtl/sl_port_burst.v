// Acceptance and check stages of one AXI address channel
//
// A burst is registered as it is taken, its highest byte is added up in the next
// cycle, and it is checked against the firewall in the cycle after. The verdict
// of that first check is held, so a later window commit cannot change it.

`include "sl_defs.vh"

module sl_port_burst #(
    parameter ID_W = `SL_AXI_ID_W
) (
    input wire clk,
    input wire rst_n,

    // AXI4 address channel
    input  wire [           ID_W-1:0] s_axi_id,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi_addr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi_len,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi_size,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi_burst,
    input  wire                       s_axi_valid,
    output wire                       s_axi_ready,

    // No burst is taken in a firewall commit cycle
    input wire block,

    // Firewall and range check
    output wire [`SL_FW_PAGE_W-1:0] chk_lo_page,
    output wire [ `SL_AXI_ADDR_W:0] chk_hi_addr,
    input  wire                     chk_legal,

    // Stage events, for fields that travel beside the burst
    output wire take,
    output wire advance,

    // Checked burst
    output wire                      m_valid,
    input  wire                      m_move,
    output wire                      m_fresh,
    output wire                      m_legal,
    output wire                      m_legal_held,
    output wire [          ID_W-1:0] m_id,
    output wire [`SL_AXI_ADDR_W-1:0] m_addr,
    output wire [ `SL_AXI_LEN_W-1:0] m_len,
    output wire [`SL_AXI_SIZE_W-1:0] m_size,
    output wire                      m_wrap,
    output wire                      m_fixed,
    output wire [  `SL_AXI_ADDR_W:0] m_hi
);

  localparam SPAN_W = 14;
  localparam PAGE_LSB = 12;

  // Acceptance stage
  reg                        s0_valid_reg;
  reg                        s0_fresh_reg;
  reg                        s0_checked_reg;
  reg                        s0_legal_reg;
  reg  [           ID_W-1:0] s0_id_reg;
  reg  [ `SL_AXI_ADDR_W-1:0] s0_addr_reg;
  reg  [  `SL_AXI_LEN_W-1:0] s0_len_reg;
  reg  [ `SL_AXI_SIZE_W-1:0] s0_size_reg;
  reg  [`SL_AXI_BURST_W-1:0] s0_burst_reg;
  reg  [   `SL_AXI_ADDR_W:0] s0_hi_reg;
  wire                       s0_check;
  wire                       s0_legal;
  wire                       s0_move;
  wire [ `SL_AXI_ADDR_W-1:0] s0_size_mask;
  wire [         SPAN_W-1:0] s0_span_m1;
  wire [   `SL_AXI_ADDR_W:0] s0_hi;

  // Check stage
  reg                        s1_valid_reg;
  reg                        s1_fresh_reg;
  reg                        s1_legal_reg;
  reg  [           ID_W-1:0] s1_id_reg;
  reg  [ `SL_AXI_ADDR_W-1:0] s1_addr_reg;
  reg  [  `SL_AXI_LEN_W-1:0] s1_len_reg;
  reg  [ `SL_AXI_SIZE_W-1:0] s1_size_reg;
  reg                        s1_wrap_reg;
  reg                        s1_fixed_reg;
  reg  [   `SL_AXI_ADDR_W:0] s1_hi_reg;

  // Ready looks at stage state only, so a second burst waits while both stages are full
  assign s_axi_ready = rst_n && !block && !(s0_valid_reg && s1_valid_reg);
  assign take = s_axi_valid && s_axi_ready;

  // Highest byte
  assign s0_size_mask = ~({`SL_AXI_ADDR_W{1'b1}} << s0_size_reg);
  assign s0_span_m1 = ({{(SPAN_W - `SL_AXI_LEN_W) {1'b0}}, s0_len_reg} << s0_size_reg) |
      s0_size_mask[SPAN_W-1:0];
  assign s0_hi = (s0_burst_reg == `SL_BURST_INCR) ?
      ({1'b0, s0_addr_reg & ~s0_size_mask} + {{(`SL_AXI_ADDR_W + 1 - SPAN_W) {1'b0}}, s0_span_m1}) :
      (s0_burst_reg == `SL_BURST_WRAP) ?
      {1'b0, s0_addr_reg | {{(`SL_AXI_ADDR_W - SPAN_W) {1'b0}}, s0_span_m1}} :
      {1'b0, s0_addr_reg | s0_size_mask};

  // A burst is checked in the first cycle its highest byte is registered: in the
  // check stage if it moved on at once, else while it waits in front of it. The
  // port holds off a commit in the cycle after a take, so the check always sees
  // the windows in force at the handshake.
  assign s0_check = s0_valid_reg && !s0_fresh_reg && !s0_checked_reg;
  assign s0_legal = s0_check ? chk_legal : s0_legal_reg;
  assign s0_move = s0_valid_reg && (!s1_valid_reg || m_move);

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg   <= 1'b0;
      s0_fresh_reg   <= 1'b0;
      s0_checked_reg <= 1'b0;
      s1_valid_reg   <= 1'b0;
      s1_fresh_reg   <= 1'b0;
    end else begin
      if (take) begin
        s0_valid_reg   <= 1'b1;
        s0_checked_reg <= 1'b0;
      end else begin
        if (s0_move) begin
          s0_valid_reg <= 1'b0;
        end
        if (s0_check) begin
          s0_checked_reg <= 1'b1;
        end
      end
      s0_fresh_reg <= take;
      if (s0_move) begin
        s1_valid_reg <= 1'b1;
      end else if (m_move) begin
        s1_valid_reg <= 1'b0;
      end
      s1_fresh_reg <= s0_move && s0_fresh_reg;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      s0_id_reg    <= s_axi_id;
      s0_addr_reg  <= s_axi_addr;
      s0_len_reg   <= s_axi_len;
      s0_size_reg  <= s_axi_size;
      s0_burst_reg <= s_axi_burst;
    end
    if (s0_check) begin
      s0_legal_reg <= chk_legal;
    end
    s0_hi_reg <= s0_hi;
    if (s0_move) begin
      s1_id_reg    <= s0_id_reg;
      s1_addr_reg  <= s0_addr_reg;
      s1_len_reg   <= s0_len_reg;
      s1_size_reg  <= s0_size_reg;
      s1_wrap_reg  <= (s0_burst_reg == `SL_BURST_WRAP);
      s1_fixed_reg <= (s0_burst_reg == `SL_BURST_FIXED);
      s1_hi_reg    <= s0_hi;
      s1_legal_reg <= s0_legal;
    end else if (s1_fresh_reg) begin
      // Keep the verdict of the first cycle, a later commit must not change it
      s1_legal_reg <= chk_legal;
    end
  end

  // One check port, taken by the check stage in its first cycle
  assign chk_lo_page = s1_fresh_reg ? s1_addr_reg[PAGE_LSB+:`SL_FW_PAGE_W] :
      s0_addr_reg[PAGE_LSB+:`SL_FW_PAGE_W];
  assign chk_hi_addr = s1_fresh_reg ? s1_hi_reg : s0_hi_reg;

  assign advance = s0_move;
  assign m_valid = s1_valid_reg;
  assign m_fresh = s1_fresh_reg;
  assign m_legal = s1_fresh_reg ? chk_legal : s1_legal_reg;
  assign m_legal_held = s1_legal_reg;
  assign m_id = s1_id_reg;
  assign m_addr = s1_addr_reg;
  assign m_len = s1_len_reg;
  assign m_size = s1_size_reg;
  assign m_wrap = s1_wrap_reg;
  assign m_fixed = s1_fixed_reg;
  assign m_hi = s1_hi_reg;

endmodule
