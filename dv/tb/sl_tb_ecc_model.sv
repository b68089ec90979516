// Testbench Reed-Solomon model of the chipkill line code

`timescale 1ns / 1ps

package sl_tb_ecc_pkg;

  localparam int SYMBOLS = 15;
  localparam int CODEWORDS = 8;

  typedef enum int {
    DEC_OK,
    DEC_CE,
    DEC_UE,
    DEC_MISADDR,
    DEC_POISON
  } dec_result_e;

  // Raw line image as seen on the DFI: cycle 0 in bits 319:0
  typedef bit [639:0] image_t;
  typedef bit [511:0] line_t;

  typedef struct {
    dec_result_e result;
    line_t       data;
    int          position;
    bit [7:0]    cw_mask;
    bit [31:0]   syndrome;
  } decode_t;

  function automatic bit [7:0] gf_mul(bit [7:0] a, bit [7:0] b);
    bit [7:0] product = 0;
    bit [7:0] x = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= x;
      x = x[7] ? ((x << 1) ^ 8'h1D) : (x << 1);
    end
    return product;
  endfunction

  // Powers of alpha, filled on first use
  bit [7:0] alpha_power[255];
  bit alpha_ready = 0;

  function automatic bit [7:0] gf_pow_alpha(int e);
    if (!alpha_ready) begin
      bit [7:0] v = 8'h01;
      for (int i = 0; i < 255; i++) begin
        alpha_power[i] = v;
        v = gf_mul(v, 8'h02);
      end
      alpha_ready = 1;
    end
    return alpha_power[((e%255)+255)%255];
  endfunction

  // Fold address {rank, bg, ba, row, col}
  function automatic bit [30:0] fold_address(bit rank, bit [2:0] bg, bit [1:0] ba, bit [17:0] row,
                                             bit [6:0] col);
    return {rank, bg, ba, row, col};
  endfunction

  // Encode: m(x) x^2 mod g(x), g(x) = x^2 + (a + a^2) x + a^3
  function automatic void encode_codeword(ref bit [7:0] c[SYMBOLS]);
    bit [7:0] r1 = 0;
    bit [7:0] r0 = 0;
    bit [7:0] feedback;
    for (int i = SYMBOLS - 1; i >= 2; i--) begin
      feedback = c[i] ^ r1;
      r1 = r0 ^ gf_mul(feedback, 8'h06);
      r0 = gf_mul(feedback, 8'h08);
    end
    c[0] = r0;
    c[1] = r1;
  endfunction

  function automatic void syndromes(const ref bit [7:0] c[SYMBOLS], output bit [7:0] s1,
                                    output bit [7:0] s2);
    s1 = 0;
    s2 = 0;
    for (int i = 0; i < SYMBOLS; i++) begin
      s1 ^= gf_mul(c[i], gf_pow_alpha(i));
      s2 ^= gf_mul(c[i], gf_pow_alpha(2 * i));
    end
  endfunction

  // Single error of a codeword: the one position i with S2 = S1 alpha^i, or -1
  function automatic int error_position(bit [7:0] s1, bit [7:0] s2);
    if (s1 != 0) for (int i = 0; i < SYMBOLS; i++) if (gf_mul(s1, gf_pow_alpha(i)) == s2) return i;
    return -1;
  endfunction

  // Its value, S1 / alpha^i
  function automatic bit [7:0] error_value(bit [7:0] s1, int position);
    return gf_mul(s1, gf_pow_alpha(-position));
  endfunction

  // Symbol d of codeword k from a raw image (devices 0..9)
  function automatic bit [7:0] image_symbol(image_t image, int k, int device);
    bit [39:0] low_beat = image[40*(2*k)+:40];
    bit [39:0] high_beat = image[40*(2*k+1)+:40];
    return {high_beat[4*device+:4], low_beat[4*device+:4]};
  endfunction

  function automatic void set_image_symbol(ref image_t image, input int k, input int device,
                                           input bit [7:0] value);
    image[40*(2*k)+4*device+:4]   = value[3:0];
    image[40*(2*k+1)+4*device+:4] = value[7:4];
  endfunction

  function automatic void codeword_from_image(image_t image, int k, bit [30:0] fold,
                                              ref bit [7:0] c[SYMBOLS]);
    bit [39:0] address = {9'd0, fold};
    for (int d = 0; d < 8; d++) c[2+d] = image_symbol(image, k, d);
    c[0] = image_symbol(image, k, 8);
    c[1] = image_symbol(image, k, 9);
    for (int j = 0; j < 5; j++) c[10+j] = address[8*j+:8];
  endfunction

  function automatic image_t encode_line(line_t data, bit [30:0] fold, bit poison = 0);
    image_t image = '0;
    bit [7:0] c[SYMBOLS];
    bit [39:0] address = {9'd0, fold};
    for (int k = 0; k < CODEWORDS; k++) begin
      for (int d = 0; d < 8; d++) c[2+d] = data[8*(8*k+d)+:8];
      for (int j = 0; j < 5; j++) c[10+j] = address[8*j+:8];
      encode_codeword(c);
      if (poison) begin
        c[0] ^= 8'hFF;
        c[1] ^= 8'hFF;
      end
      for (int d = 0; d < 8; d++) set_image_symbol(image, k, d, c[2+d]);
      set_image_symbol(image, k, 8, c[0]);
      set_image_symbol(image, k, 9, c[1]);
    end
    return image;
  endfunction

  function automatic line_t image_data(image_t image);
    line_t data;
    for (int k = 0; k < CODEWORDS; k++)
    for (int d = 0; d < 8; d++) data[8*(8*k+d)+:8] = image_symbol(image, k, d);
    return data;
  endfunction

  function automatic decode_t decode_line(image_t image, bit [30:0] fold);
    decode_t outcome;
    bit [7:0] c[SYMBOLS];
    bit [7:0] s1, s2;
    int location[CODEWORDS];
    int common = -1;
    bit consistent = 1;
    bit poisoned = 1;
    outcome.data = image_data(image);
    outcome.cw_mask = 0;
    outcome.position = 15;
    outcome.syndrome = 0;
    for (int k = 0; k < CODEWORDS; k++) begin
      codeword_from_image(image, k, fold, c);
      syndromes(c, s1, s2);
      if (s1 != 8'h1C || s2 != 8'h24) poisoned = 0;
      location[k] = -1;
      if (s1 == 0 && s2 == 0) continue;
      if (outcome.cw_mask == 0) outcome.syndrome[15:0] = {s2, s1};
      outcome.cw_mask[k] = 1;
      location[k] = error_position(s1, s2);
      if (location[k] < 0) consistent = 0;
      else if (common < 0) common = location[k];
      else if (common != location[k]) consistent = 0;
      if (location[k] >= 2 && location[k] < 10)
        outcome.data[8*(8*k+location[k]-2)+:8] ^= error_value(s1, location[k]);
    end
    if (outcome.cw_mask == 0) outcome.result = DEC_OK;
    else if (poisoned) outcome.result = DEC_POISON;
    else if (!consistent) outcome.result = DEC_UE;
    else if (common < 10) begin
      outcome.result   = DEC_CE;
      outcome.position = common;
    end else begin
      outcome.result   = DEC_MISADDR;
      outcome.position = common;
    end
    if (outcome.result inside {DEC_UE, DEC_MISADDR, DEC_POISON}) outcome.data = image_data(image);
    outcome.syndrome[23:16] = outcome.cw_mask;
    outcome.syndrome[27:24] = outcome.position;
    return outcome;
  endfunction

  // Error log type of a decode: 1 CE, 2 UE, 3 MISADDR, 4 POISON, 0 for a clean line
  function automatic int log_type(dec_result_e result);
    case (result)
      DEC_CE: return 1;
      DEC_UE: return 2;
      DEC_MISADDR: return 3;
      DEC_POISON: return 4;
      default: return 0;
    endcase
  endfunction

  // The worked example of the ECC section, codeword 0 only, against this model
  function automatic string worked_example_mismatch();
    bit [30:0] fold = fold_address(1, 3'd5, 2'd2, 18'h12345, 7'h3A);
    line_t data = 64'hEFCD_AB89_6745_2301;
    image_t image;
    image_t bad;
    decode_t outcome;
    if (fold != 31'h6C91_A2BA) return $sformatf("fold address 0x%08h", fold);
    image = encode_line(data, fold);
    if (image_symbol(image, 0, 8) != 8'hD0 || image_symbol(image, 0, 9) != 8'hA8)
      return $sformatf(
          "check symbols %02h %02h", image_symbol(image, 0, 8), image_symbol(image, 0, 9)
      );
    if (image[79:0] != 80'hADEC_A864_2080_FDB9_7531)
      return $sformatf("first beats 0x%020h", image[79:0]);

    // Device 3 XOR 0x5A in codeword 0 only
    bad = image;
    set_image_symbol(bad, 0, 3, image_symbol(image, 0, 3) ^ 8'h5A);
    outcome = decode_line(bad, fold);
    if (outcome.result != DEC_CE || outcome.syndrome != 32'h0501_308F || outcome.data != data)
      return $sformatf(
          "device 3 error gives result %0d syndrome 0x%08h", outcome.result, outcome.syndrome
      );

    // Row 0x12344 read where 0x12345 was written
    outcome = decode_line(image, fold_address(1, 3'd5, 2'd2, 18'h12344, 7'h3A));
    if (outcome.result != DEC_MISADDR || outcome.syndrome[15:0] != 16'h0C98 ||
        outcome.position != 10)
      return $sformatf(
          "misaddressed read gives result %0d syndrome 0x%08h", outcome.result, outcome.syndrome
      );

    // Poisoned line
    outcome = decode_line(encode_line(data, fold, 1), fold);
    if (outcome.result != DEC_POISON || outcome.syndrome != 32'h0FFF_241C)
      return $sformatf(
          "poisoned line gives result %0d syndrome 0x%08h", outcome.result, outcome.syndrome
      );
    return "";
  endfunction

  // Valid codeword, poisoned codeword or neither
  function automatic int classify_image(image_t image, bit [30:0] fold);
    image_t clean = encode_line(image_data(image), fold, 0);
    image_t poisoned = encode_line(image_data(image), fold, 1);
    if (image == clean) return 0;
    if (image == poisoned) return 1;
    return 2;
  endfunction

endpackage
