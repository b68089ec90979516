// Formal wrapper of sl_ecc: one line written, corrupted on one device or one virtual symbol, read back

`include "sl_defs.vh"

module sl_ecc_fv (
    input wire clk
);

  localparam SYM_W = `SL_SYM_W;
  localparam BEAT_W = 40;
  localparam STEP_W = 5;
  localparam [STEP_W-1:0] STEP_LAST = 5'd10;

  localparam [1:0] MODE_CLEAN = 2'd0;
  localparam [1:0] MODE_DEVICE = 2'd1;
  localparam [1:0] MODE_ADDRESS = 2'd2;

  // Symbolic constants: registers that hold their unknown first value
  reg [`SL_LINE_W-1:0] line_reg;
  reg [`SL_FOLD_W-1:0] fold_reg;
  reg [ `SL_TAG_W-1:0] tag_reg;
  reg [           1:0] mode_reg;
  reg [           3:0] device_reg;
  reg [           1:0] virt_reg;
  reg [   8*SYM_W-1:0] device_err_reg;
  reg [     SYM_W-1:0] virt_err_reg;
  reg                  gap_read_reg;
  reg                  gap_half_reg;

  always @(posedge clk) begin
    line_reg       <= line_reg;
    fold_reg       <= fold_reg;
    tag_reg        <= tag_reg;
    mode_reg       <= mode_reg;
    device_reg     <= device_reg;
    virt_reg       <= virt_reg;
    device_err_reg <= device_err_reg;
    virt_err_reg   <= virt_err_reg;
    gap_read_reg   <= gap_read_reg;
    gap_half_reg   <= gap_half_reg;
  end

  // Address error: one non-zero byte of the fold address, v0 to v3
  wire [39:0] virt_shifted = {32'd0, virt_err_reg} << {virt_reg, 3'b000};
  wire [`SL_FOLD_W-1:0] fold_err = virt_shifted[`SL_FOLD_W-1:0];
  wire [39:0] fold_err_wide = {9'd0, fold_err};

  // Device error: one device, any value per codeword, at least one non-zero
  always @(*) begin
    assume (mode_reg != 2'd3);
    assume (device_reg < 4'd10);
    if (mode_reg == MODE_DEVICE) assume (device_err_reg != 0);
    if (mode_reg == MODE_ADDRESS) assume (fold_err != 0);
  end

  // Timeline: reset, two encoded halves, two read halves after symbolic gaps
  reg [STEP_W-1:0] step_reg = {STEP_W{1'b0}};

  always @(posedge clk) begin
    if (step_reg != STEP_LAST) step_reg <= step_reg + 1'b1;
  end

  wire [STEP_W-1:0] step_read0 = 5'd3 + gap_read_reg;
  wire [STEP_W-1:0] step_read1 = step_read0 + 5'd1 + gap_half_reg;
  wire [STEP_W-1:0] step_out = step_read1 + 5'd3;

  wire rst_n = (step_reg != 0);

  // The encoder runs in every cycle on the half being read, and the read data are
  // its lanes before the output register. The register itself is checked below.
  // Keeping encoder and syndrome in one combinational cone lets the model's
  // preparation cancel the data and address terms exactly.
  wire enc_half = (step_reg >= step_read1);
  wire [    `SL_HALF_W-1:0] enc_data = enc_half ? line_reg[`SL_HALF_W+:`SL_HALF_W] : line_reg[0+:`SL_HALF_W];
  wire m_wdata_valid;
  wire [`SL_DFI_DATA_W-1:0] m_wdata;
  wire [`SL_DFI_DATA_W-1:0] lanes = dut.u_enc.lanes;
  reg [`SL_DFI_DATA_W-1:0] lanes_prev_reg;

  always @(posedge clk) lanes_prev_reg <= lanes;

  // Device error laid on the lanes: low nibble in beat 2k, high nibble in beat 2k+1
  reg [2*`SL_DFI_DATA_W-1:0] lane_err;

  always @(*) begin : p_lane_err
    integer cw;
    integer dev;
    lane_err = {2 * `SL_DFI_DATA_W{1'b0}};
    for (cw = 0; cw < `SL_CW_PER_LINE; cw = cw + 1) begin
      for (dev = 0; dev < 10; dev = dev + 1) begin
        if (mode_reg == MODE_DEVICE && device_reg == dev) begin
          lane_err[(2*cw)*BEAT_W+4*dev+:4]   = device_err_reg[cw*SYM_W+:4];
          lane_err[(2*cw+1)*BEAT_W+4*dev+:4] = device_err_reg[cw*SYM_W+4+:4];
        end
      end
    end
  end

  wire rd_valid = rst_n && ((step_reg == step_read0) || (step_reg == step_read1));
  wire rd_half = (step_reg == step_read1);
  wire [`SL_DFI_DATA_W-1:0] rd_data = lanes ^ (rd_half ? lane_err[`SL_DFI_DATA_W+:`SL_DFI_DATA_W] : lane_err[0+:`SL_DFI_DATA_W]);
  wire [`SL_FOLD_W-1:0] rd_fold = (mode_reg == MODE_ADDRESS) ? fold_reg ^ fold_err : fold_reg;

  wire m_dec_valid;
  wire [`SL_TAG_W-1:0] m_dec_tag;
  wire [`SL_LINE_W-1:0] m_dec_data;
  wire [`SL_ECC_RES_W-1:0] m_dec_result;
  wire [`SL_ERR_SYND_W-1:0] m_dec_synd;
  wire [`SL_FOLD_W-1:0] m_dec_fold;

  sl_ecc dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_wdata_valid (rst_n),
      .s_wdata_half  (enc_half),
      .s_wdata       (enc_data),
      .s_wdata_fold  (fold_reg),
      .s_wdata_poison(1'b0),
      .m_wdata_valid (m_wdata_valid),
      .m_wdata       (m_wdata),
      .s_rd_valid    (rd_valid),
      .s_rd_half     (rd_half),
      .s_rd_data     (rd_data),
      .s_rd_tag      (tag_reg),
      .s_rd_fold     (rd_fold),
      .m_dec_valid   (m_dec_valid),
      .m_dec_tag     (m_dec_tag),
      .m_dec_data    (m_dec_data),
      .m_dec_result  (m_dec_result),
      .m_dec_synd    (m_dec_synd),
      .m_dec_fold    (m_dec_fold)
  );

  // Expected decode
  reg [7:0] device_mask;

  always @(*) begin : p_mask
    integer cw;
    for (cw = 0; cw < 8; cw = cw + 1) device_mask[cw] = |device_err_reg[cw*SYM_W+:SYM_W];
  end

  wire [              3:0] device_pos = (device_reg < 4'd8) ? device_reg + 4'd2 : device_reg - 4'd8;

  reg  [`SL_ECC_RES_W-1:0] expect_result;
  reg  [              3:0] expect_pos;
  reg  [              7:0] expect_mask;

  always @(*) begin
    case (mode_reg)
      MODE_DEVICE: begin
        expect_result = `SL_ECC_CE;
        expect_pos    = device_pos;
        expect_mask   = device_mask;
      end
      MODE_ADDRESS: begin
        expect_result = `SL_ECC_MISADDR;
        expect_pos    = 4'd10 + virt_reg;
        expect_mask   = 8'hFF;
      end
      default: begin
        expect_result = `SL_ECC_OK;
        expect_pos    = 4'd15;
        expect_mask   = 8'h00;
      end
    endcase
  end

  // Syndromes that the error alone gives: e alpha^p and e alpha^2p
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

  function [SYM_W-1:0] alpha_pow;
    input integer power;
    integer step;
    begin
      alpha_pow = 8'h01;
      for (step = 0; step < power; step = step + 1) alpha_pow = gf_mul(alpha_pow, 8'h02);
    end
  endfunction

  function [2*SYM_W-1:0] error_syndrome;
    input [SYM_W-1:0] value;
    input [3:0] position;
    integer p;
    begin
      error_syndrome = {2 * SYM_W{1'b0}};
      for (p = 0; p < 15; p = p + 1) begin
        if (position == p)
          error_syndrome = {gf_mul(value, alpha_pow(2 * p)), gf_mul(value, alpha_pow(p))};
      end
    end
  endfunction

  reg [8*SYM_W-1:0] expect_s1;
  reg [8*SYM_W-1:0] expect_s2;

  always @(*) begin : p_expect_syndrome
    integer cw;
    reg [2*SYM_W-1:0] pair;
    for (cw = 0; cw < 8; cw = cw + 1) begin
      case (mode_reg)
        MODE_DEVICE: pair = error_syndrome(device_err_reg[cw*SYM_W+:SYM_W], device_pos);
        MODE_ADDRESS:
        pair = error_syndrome(fold_err_wide[{virt_reg, 3'b000}+:SYM_W], 4'd10 + virt_reg);
        default: pair = {2 * SYM_W{1'b0}};
      endcase
      expect_s1[cw*SYM_W+:SYM_W] = pair[SYM_W-1:0];
      expect_s2[cw*SYM_W+:SYM_W] = pair[SYM_W+:SYM_W];
    end
  end

  // Syndromes of the half on the read port, before the syndrome register
  wire [4*SYM_W-1:0] half_s1 = rd_half ? expect_s1[32+:32] : expect_s1[0+:32];
  wire [4*SYM_W-1:0] half_s2 = rd_half ? expect_s2[32+:32] : expect_s2[0+:32];

  // Expected values along the decoder pipeline
  reg rd_half_prev_reg;

  always @(posedge clk) rd_half_prev_reg <= rd_half;

  wire [   4*SYM_W-1:0] loaded_s1 = rd_half_prev_reg ? expect_s1[32+:32] : expect_s1[0+:32];
  wire [   4*SYM_W-1:0] loaded_s2 = rd_half_prev_reg ? expect_s2[32+:32] : expect_s2[0+:32];

  reg  [`SL_LINE_W-1:0] data_err;
  reg  [       8*4-1:0] expect_slot_pos;

  always @(*) begin : p_data_err
    integer cw;
    data_err = {`SL_LINE_W{1'b0}};
    for (cw = 0; cw < 8; cw = cw + 1) begin
      if (mode_reg == MODE_DEVICE && device_reg < 4'd8)
        data_err[cw*64+8*device_reg+:8] = device_err_reg[cw*SYM_W+:SYM_W];
      expect_slot_pos[cw*4+:4] = expect_mask[cw] ? expect_pos : 4'd0;
    end
  end

  reg [8*4-1:0] slot_pos_used;

  always @(*) begin : p_slot_pos
    integer cw;
    for (cw = 0; cw < 8; cw = cw + 1)
    slot_pos_used[cw*4+:4] = dut.u_dec.slot_nonzero_reg[cw] ? dut.u_dec.slot_pos_reg[cw*4+:4] : 4'd0;
  end

  wire syn_loaded = rst_n && dut.u_dec.syn_valid_reg;
  wire line_ready = rst_n && dut.u_dec.line_valid_reg;

  wire [3:0] half_mask = rd_half_prev_reg ? expect_mask[7:4] : expect_mask[3:0];
  reg [4*4-1:0] half_pos;
  reg [4*4-1:0] loc_pos_used;

  always @(*) begin : p_half_pos
    integer cw;
    for (cw = 0; cw < 4; cw = cw + 1) begin
      half_pos[cw*4+:4] = half_mask[cw] ? expect_pos : 4'd0;
      loc_pos_used[cw*4+:4] = dut.u_dec.loc_nonzero[cw] ? dut.u_dec.loc_pos[cw*4+:4] : 4'd0;
    end
  end

  wire syndromes_loaded = dut.u_dec.syn_s1_reg == loaded_s1 && dut.u_dec.syn_s2_reg == loaded_s2;
  // A failed device or a wrong virtual symbol never gives the syndromes of
  // the poison pattern
  wire located = dut.u_dec.loc_nonzero == half_mask &&
      (dut.u_dec.loc_found & half_mask) == half_mask && loc_pos_used == half_pos &&
      dut.u_dec.loc_poison == 4'd0;
  wire slots_located = dut.u_dec.slot_nonzero_reg == expect_mask &&
      (dut.u_dec.slot_found_reg & expect_mask) == expect_mask &&
      slot_pos_used == expect_slot_pos && dut.u_dec.slot_s1_reg == expect_s1 &&
      dut.u_dec.slot_poison_reg == 8'd0;
  wire decided = (dut.u_dec.corrected ^ dut.u_dec.slot_data_reg) == data_err &&
      dut.u_dec.result == expect_result && dut.u_dec.report_pos == expect_pos;

`ifdef SL_ECC_SYNDROME_STAGE
  // Syndrome stage: a stored line plus an error gives the syndromes of the error
  a_syndrome :
  assert property (@(posedge clk) !rd_valid ||
      (dut.u_dec.syn_s1 == half_s1 && dut.u_dec.syn_s2 == half_s2));
`elsif SL_ECC_DECODE_STAGE
  // Decode stage: the locator and the correction and decision logic, each a
  // combinational function of its registers, give the expected values from
  // the expected syndromes
  a_locate :
  assert property (@(posedge clk) !(syn_loaded && syndromes_loaded) || located);
  a_decide :
  assert property (@(posedge clk) !(line_ready && slots_located) || decided);
`else
  // Pipeline proof: the syndrome, locator and decision logic are cut and
  // give the values that the stage proofs show, and the registers in
  // between carry them to the outputs
  always @(*) begin
    if (rd_valid) assume (dut.u_dec.syn_s1 == half_s1 && dut.u_dec.syn_s2 == half_s2);
    if (syn_loaded) assume (located);
    if (line_ready) assume (decided);
  end

  a_syndrome_registered :
  assert property (@(posedge clk) !syn_loaded || syndromes_loaded);
  a_located :
  assert property (@(posedge clk) !line_ready ||
      (slots_located && dut.u_dec.slot_data_reg == (line_reg ^ data_err)));

  // Checks at the output
  reg done_reg = 1'b0;

  always @(posedge clk) begin
    if (rst_n && m_dec_valid) done_reg <= 1'b1;
  end

  wire out_step = (step_reg == step_out);
  wire out_valid = rst_n && m_dec_valid;

  a_encoder_register :
  assert property (@(posedge clk) step_reg < 5'd2 || (m_wdata_valid && m_wdata == lanes_prev_reg));
  a_valid_when_due :
  assert property (@(posedge clk) !rst_n || (m_dec_valid == out_step));
  a_result :
  assert property (@(posedge clk) !out_valid || m_dec_result == expect_result);
  a_data :
  assert property (@(posedge clk) !out_valid || m_dec_data == line_reg);
  a_position :
  assert property (@(posedge clk) !out_valid || m_dec_synd[27:24] == expect_pos);
  a_mask :
  assert property (@(posedge clk) !out_valid || m_dec_synd[23:16] == expect_mask);
  a_tag_fold :
  assert property (@(posedge clk) !out_valid || (m_dec_tag == tag_reg && m_dec_fold == rd_fold));
  a_done :
  assert property (@(posedge clk) step_reg != STEP_LAST || done_reg);
`endif

endmodule
