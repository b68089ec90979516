// Reed-Solomon line decoder, one half-line per cycle in, whole lines out
//
// The syndrome stage computes S1 and S2 of the four codewords of a half, the
// locator stage compares S2 against the fifteen constant multiples S1 alpha^i, and
// the located half is parked in its own slot. When the second half lands, the
// correction stage checks that every non-zero codeword points at the same position,
// corrects data devices, and registers the line. A line whose eight codewords all
// carry the syndromes of inverted check symbols was written as poison and is
// reported as such. m_dec_valid rises exactly three cycles after the s_rd_valid of
// the second half.

`include "sl_defs.vh"

module sl_ecc_dec (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_rd_valid,
    input  wire                      s_rd_half,
    input  wire [`SL_DFI_DATA_W-1:0] s_rd_data,
    input  wire [     `SL_TAG_W-1:0] s_rd_tag,
    input  wire [    `SL_FOLD_W-1:0] s_rd_fold,
    output wire                      m_dec_valid,
    output wire [     `SL_TAG_W-1:0] m_dec_tag,
    output wire [    `SL_LINE_W-1:0] m_dec_data,
    output wire [ `SL_ECC_RES_W-1:0] m_dec_result,
    output wire [`SL_ERR_SYND_W-1:0] m_dec_synd,
    output wire [    `SL_FOLD_W-1:0] m_dec_fold
);

  localparam SYM_W = `SL_SYM_W;
  localparam DEV_W = 4;
  localparam BEAT_W = `SL_DEV_PER_SC * DEV_W;
  localparam NUM_POS = 15;
  localparam FIRST_DATA = 2;
  localparam FIRST_VIRT = 10;
  localparam NUM_VIRT = 5;
  localparam VIRT_W = NUM_VIRT * SYM_W;
  localparam POS_W = `SL_ECC_POS_W;
  localparam [POS_W-1:0] POS_NONE = 4'd15;
  localparam CW_HALF = `SL_CW_PER_HALF;
  localparam CW_LINE = `SL_CW_PER_LINE;
  localparam CW_DATA_W = `SL_DATA_DEV * SYM_W;

  // GF(2^8) multiply, used only with a constant operand
  function [SYM_W-1:0] gf_mul;
    input [SYM_W-1:0] a;
    input [SYM_W-1:0] b;
    integer bit_index;
    reg [SYM_W-1:0] shifted;
    begin
      gf_mul  = {SYM_W{1'b0}};
      shifted = a;
      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
        if (b[bit_index]) gf_mul = gf_mul ^ shifted;
        shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1D : 8'h00);
      end
    end
  endfunction

  // alpha^power for a constant power, alpha^255 = 1
  function [SYM_W-1:0] gf_pow;
    input integer power;
    integer step;
    begin
      gf_pow = 8'h01;
      for (step = 0; step < power % 255; step = step + 1) gf_pow = gf_mul(gf_pow, 8'h02);
    end
  endfunction

  // Syndrome stage
  wire [       VIRT_W-1:0] virt = {{(VIRT_W - `SL_FOLD_W) {1'b0}}, s_rd_fold};

  reg                      syn_valid_reg;
  reg                      syn_half_reg;
  reg  [    `SL_TAG_W-1:0] syn_tag_reg;
  reg  [   `SL_FOLD_W-1:0] syn_fold_reg;
  reg  [CW_HALF*SYM_W-1:0] syn_s1_reg;
  reg  [CW_HALF*SYM_W-1:0] syn_s2_reg;
  reg  [   `SL_HALF_W-1:0] syn_data_reg;
  wire [CW_HALF*SYM_W-1:0] syn_s1;
  wire [CW_HALF*SYM_W-1:0] syn_s2;
  wire [   `SL_HALF_W-1:0] syn_data;

  genvar cw, dev, pos;
  generate
    for (cw = 0; cw < CW_HALF; cw = cw + 1) begin : g_syn
      wire [`SL_DEV_PER_SC*SYM_W-1:0] stored;
      reg  [               SYM_W-1:0] s1;
      reg  [               SYM_W-1:0] s2;

      // Lanes: low nibbles in beat 2cw, high nibbles in beat 2cw+1
      for (dev = 0; dev < `SL_DEV_PER_SC; dev = dev + 1) begin : g_dev
        assign stored[dev*SYM_W+:DEV_W]       = s_rd_data[(2*cw)*BEAT_W+dev*DEV_W+:DEV_W];
        assign stored[dev*SYM_W+DEV_W+:DEV_W] = s_rd_data[(2*cw+1)*BEAT_W+dev*DEV_W+:DEV_W];
      end

      // Devices 8 and 9 are positions 0 and 1, data device d is position d+2
      always @(*) begin : p_synd
        integer p;
        reg [SYM_W-1:0] sym;
        s1 = {SYM_W{1'b0}};
        s2 = {SYM_W{1'b0}};
        for (p = 0; p < NUM_POS; p = p + 1) begin
          if (p < FIRST_DATA) sym = stored[(`SL_DATA_DEV+p)*SYM_W+:SYM_W];
          else if (p < FIRST_VIRT) sym = stored[(p-FIRST_DATA)*SYM_W+:SYM_W];
          else sym = virt[(p-FIRST_VIRT)*SYM_W+:SYM_W];
          s1 = s1 ^ gf_mul(sym, gf_pow(p));
          s2 = s2 ^ gf_mul(sym, gf_pow(2 * p));
        end
      end

      assign syn_s1[cw*SYM_W+:SYM_W] = s1;
      assign syn_s2[cw*SYM_W+:SYM_W] = s2;
      assign syn_data[cw*CW_DATA_W+:CW_DATA_W] = stored[CW_DATA_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) syn_valid_reg <= 1'b0;
    else syn_valid_reg <= s_rd_valid;
  end

  always @(posedge clk) begin
    if (s_rd_valid) begin
      syn_half_reg <= s_rd_half;
      syn_tag_reg  <= s_rd_tag;
      syn_fold_reg <= s_rd_fold;
      syn_s1_reg   <= syn_s1;
      syn_s2_reg   <= syn_s2;
      syn_data_reg <= syn_data;
    end
  end

  // Locator stage
  wire [      CW_HALF-1:0] loc_nonzero;
  wire [      CW_HALF-1:0] loc_found;
  wire [      CW_HALF-1:0] loc_poison;
  wire [CW_HALF*POS_W-1:0] loc_pos;

  generate
    for (cw = 0; cw < CW_HALF; cw = cw + 1) begin : g_loc
      wire [  SYM_W-1:0] s1 = syn_s1_reg[cw*SYM_W+:SYM_W];
      wire [  SYM_W-1:0] s2 = syn_s2_reg[cw*SYM_W+:SYM_W];
      wire [NUM_POS-1:0] match;
      reg  [  POS_W-1:0] encoded;

      for (pos = 0; pos < NUM_POS; pos = pos + 1) begin : g_cmp
        assign match[pos] = (s2 == gf_mul(s1, gf_pow(pos)));
      end

      // At most one position matches when S1 is non-zero
      always @(*) begin : p_encode
        integer p;
        encoded = {POS_W{1'b0}};
        for (p = 0; p < NUM_POS; p = p + 1) begin
          if (match[p]) encoded = encoded | p[POS_W-1:0];
        end
      end

      assign loc_nonzero[cw] = |{s1, s2};
      assign loc_found[cw] = (|s1) & (|match);
      assign loc_poison[cw] = (s1 == `SL_POISON_S1) & (s2 == `SL_POISON_S2);
      assign loc_pos[cw*POS_W+:POS_W] = encoded;
    end
  endgenerate

  // Half slots, indexed by half
  reg                     line_valid_reg;
  reg [    `SL_TAG_W-1:0] line_tag_reg;
  reg [   `SL_FOLD_W-1:0] line_fold_reg;
  reg [      CW_LINE-1:0] slot_nonzero_reg;
  reg [      CW_LINE-1:0] slot_found_reg;
  reg [      CW_LINE-1:0] slot_poison_reg;
  reg [CW_LINE*POS_W-1:0] slot_pos_reg;
  reg [CW_LINE*SYM_W-1:0] slot_s1_reg;
  reg [CW_LINE*SYM_W-1:0] slot_s2_reg;
  reg [   `SL_LINE_W-1:0] slot_data_reg;

  always @(posedge clk) begin
    if (!rst_n) line_valid_reg <= 1'b0;
    else line_valid_reg <= syn_valid_reg & syn_half_reg;
  end

  always @(posedge clk) begin
    if (syn_valid_reg && !syn_half_reg) begin
      slot_nonzero_reg[0+:CW_HALF]   <= loc_nonzero;
      slot_found_reg[0+:CW_HALF]     <= loc_found;
      slot_poison_reg[0+:CW_HALF]    <= loc_poison;
      slot_pos_reg[0+:CW_HALF*POS_W] <= loc_pos;
      slot_s1_reg[0+:CW_HALF*SYM_W]  <= syn_s1_reg;
      slot_s2_reg[0+:CW_HALF*SYM_W]  <= syn_s2_reg;
      slot_data_reg[0+:`SL_HALF_W]   <= syn_data_reg;
    end
    if (syn_valid_reg && syn_half_reg) begin
      slot_nonzero_reg[CW_HALF+:CW_HALF]         <= loc_nonzero;
      slot_found_reg[CW_HALF+:CW_HALF]           <= loc_found;
      slot_poison_reg[CW_HALF+:CW_HALF]          <= loc_poison;
      slot_pos_reg[CW_HALF*POS_W+:CW_HALF*POS_W] <= loc_pos;
      slot_s1_reg[CW_HALF*SYM_W+:CW_HALF*SYM_W]  <= syn_s1_reg;
      slot_s2_reg[CW_HALF*SYM_W+:CW_HALF*SYM_W]  <= syn_s2_reg;
      slot_data_reg[`SL_HALF_W+:`SL_HALF_W]      <= syn_data_reg;
      line_tag_reg                               <= syn_tag_reg;
      line_fold_reg                              <= syn_fold_reg;
    end
  end

  // Correction stage
  wire [`SL_LINE_W-1:0] corrected;

  generate
    for (cw = 0; cw < CW_LINE; cw = cw + 1) begin : g_fix
      wire [SYM_W-1:0] s1 = slot_s1_reg[cw*SYM_W+:SYM_W];
      wire [POS_W-1:0] at = slot_pos_reg[cw*POS_W+:POS_W];

      // Error value at position p is S1 alpha^-p
      for (dev = 0; dev < `SL_DATA_DEV; dev = dev + 1) begin : g_dev
        wire hit = slot_found_reg[cw] && (at == FIRST_DATA + dev);
        wire [SYM_W-1:0] raw = slot_data_reg[cw*CW_DATA_W+dev*SYM_W+:SYM_W];
        assign corrected[cw*CW_DATA_W+dev*SYM_W+:SYM_W] = hit ? raw ^ gf_mul(
            s1, gf_pow(255 - FIRST_DATA - dev)
        ) : raw;
      end
    end
  endgenerate

  // Line decision: every non-zero codeword located at one common position
  reg [        POS_W-1:0] common_pos;
  reg                     consistent;
  reg [        SYM_W-1:0] first_s1;
  reg [        SYM_W-1:0] first_s2;
  reg [`SL_ECC_RES_W-1:0] result;
  reg [        POS_W-1:0] report_pos;

  always @(*) begin : p_decide
    integer k;
    common_pos = {POS_W{1'b0}};
    for (k = 0; k < CW_LINE; k = k + 1) begin
      if (slot_nonzero_reg[k]) common_pos = common_pos | slot_pos_reg[k*POS_W+:POS_W];
    end

    consistent = 1'b1;
    for (k = 0; k < CW_LINE; k = k + 1) begin
      if (slot_nonzero_reg[k] && (!slot_found_reg[k] || slot_pos_reg[k*POS_W+:POS_W] != common_pos))
        consistent = 1'b0;
    end

    first_s1 = {SYM_W{1'b0}};
    first_s2 = {SYM_W{1'b0}};
    for (k = CW_LINE - 1; k >= 0; k = k - 1) begin
      if (slot_nonzero_reg[k]) begin
        first_s1 = slot_s1_reg[k*SYM_W+:SYM_W];
        first_s2 = slot_s2_reg[k*SYM_W+:SYM_W];
      end
    end

    report_pos = POS_NONE;
    if (!(|slot_nonzero_reg)) result = `SL_ECC_OK;
    else if (&slot_poison_reg) result = `SL_ECC_POISON;
    else if (!consistent) result = `SL_ECC_UE;
    else begin
      report_pos = common_pos;
      if (common_pos >= FIRST_VIRT) result = `SL_ECC_MISADDR;
      else result = `SL_ECC_CE;
    end
  end

  // Output register
  reg                      out_valid_reg;
  reg [     `SL_TAG_W-1:0] out_tag_reg;
  reg [    `SL_FOLD_W-1:0] out_fold_reg;
  reg [    `SL_LINE_W-1:0] out_data_reg;
  reg [ `SL_ECC_RES_W-1:0] out_result_reg;
  reg [`SL_ERR_SYND_W-1:0] out_synd_reg;

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else out_valid_reg <= line_valid_reg;
  end

  always @(posedge clk) begin
    if (line_valid_reg) begin
      out_tag_reg    <= line_tag_reg;
      out_fold_reg   <= line_fold_reg;
      out_data_reg   <= (result == `SL_ECC_CE) ? corrected : slot_data_reg;
      out_result_reg <= result;
      out_synd_reg   <= {4'd0, report_pos, slot_nonzero_reg, first_s2, first_s1};
    end
  end

  assign m_dec_valid  = out_valid_reg;
  assign m_dec_tag    = out_tag_reg;
  assign m_dec_fold   = out_fold_reg;
  assign m_dec_data   = out_data_reg;
  assign m_dec_result = out_result_reg;
  assign m_dec_synd   = out_synd_reg;

endmodule
