// Reed-Solomon encoder, one half-line (four codewords) per cycle
//
// Each codeword gets its two check symbols as a constant-multiplier XOR sum over its
// eight data symbols and the five virtual symbols of the fold address. A poisoned
// line has both check symbols inverted. The result is laid out on the DFI lanes and
// registered once.

`include "sl_defs.vh"

module sl_ecc_enc (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_wdata_valid,
    input  wire                      s_wdata_half,
    input  wire [    `SL_HALF_W-1:0] s_wdata,
    input  wire [    `SL_FOLD_W-1:0] s_wdata_fold,
    input  wire                      s_wdata_poison,
    output wire                      m_wdata_valid,
    output wire [`SL_DFI_DATA_W-1:0] m_wdata
);

  localparam SYM_W = `SL_SYM_W;
  localparam DEV_W = 4;
  localparam BEAT_W = `SL_DEV_PER_SC * DEV_W;
  localparam NUM_POS = 15;
  localparam FIRST_VIRT = 10;
  localparam NUM_VIRT = 5;
  localparam VIRT_W = NUM_VIRT * SYM_W;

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

  // x^p mod g(x) = hi x + lo, with g(x) = x^2 + 06 x + 08
  function [2*SYM_W-1:0] xpow_mod_g;
    input integer power;
    integer step;
    reg [SYM_W-1:0] lo;
    reg [SYM_W-1:0] hi;
    reg [SYM_W-1:0] hi_next;
    begin
      lo = 8'h01;
      hi = 8'h00;
      for (step = 0; step < power; step = step + 1) begin
        hi_next = gf_mul(hi, 8'h06) ^ lo;
        lo      = gf_mul(hi, 8'h08);
        hi      = hi_next;
      end
      xpow_mod_g = {hi, lo};
    end
  endfunction

  wire [VIRT_W-1:0] virt = {{(VIRT_W - `SL_FOLD_W) {1'b0}}, s_wdata_fold};

  wire [`SL_DFI_DATA_W-1:0] lanes;

  genvar cw, dev;
  generate
    for (cw = 0; cw < `SL_CW_PER_HALF; cw = cw + 1) begin : g_cw
      wire [  `SL_DATA_DEV*SYM_W-1:0] data = s_wdata[cw*`SL_DATA_DEV*SYM_W+:`SL_DATA_DEV*SYM_W];
      reg  [               SYM_W-1:0] check0;
      reg  [               SYM_W-1:0] check1;
      wire [`SL_DEV_PER_SC*SYM_W-1:0] stored;

      // Check symbols
      always @(*) begin : p_check
        integer pos;
        reg [SYM_W-1:0] sym;
        reg [2*SYM_W-1:0] coeff;
        check0 = {SYM_W{1'b0}};
        check1 = {SYM_W{1'b0}};
        for (pos = 2; pos < NUM_POS; pos = pos + 1) begin
          if (pos < FIRST_VIRT) sym = data[(pos-2)*SYM_W+:SYM_W];
          else sym = virt[(pos-FIRST_VIRT)*SYM_W+:SYM_W];
          coeff  = xpow_mod_g(pos);
          check0 = check0 ^ gf_mul(sym, coeff[SYM_W-1:0]);
          check1 = check1 ^ gf_mul(sym, coeff[2*SYM_W-1:SYM_W]);
        end
        if (s_wdata_poison) begin
          check0 = ~check0;
          check1 = ~check1;
        end
      end

      assign stored = {check1, check0, data};

      // Lanes: low nibbles in beat 2cw, high nibbles in beat 2cw+1
      for (dev = 0; dev < `SL_DEV_PER_SC; dev = dev + 1) begin : g_dev
        assign lanes[(2*cw)*BEAT_W+dev*DEV_W+:DEV_W]   = stored[dev*SYM_W+:DEV_W];
        assign lanes[(2*cw+1)*BEAT_W+dev*DEV_W+:DEV_W] = stored[dev*SYM_W+DEV_W+:DEV_W];
      end
    end
  endgenerate

  // Output register
  reg                      valid_reg;
  reg [`SL_DFI_DATA_W-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= 1'b0;
    else valid_reg <= s_wdata_valid;
  end

  always @(posedge clk) begin
    if (s_wdata_valid) data_reg <= lanes;
  end

  assign m_wdata_valid = valid_reg;
  assign m_wdata       = data_reg;

  // The half index does not change the code, every codeword is encoded alike
  wire unused_half = s_wdata_half;

endmodule
