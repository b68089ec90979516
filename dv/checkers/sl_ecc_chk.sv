// Bound checker of sl_ecc: valid pipelines and half order

`include "sl_defs.vh"

module sl_ecc_chk
  import sl_tb_ecc_pkg::*;
(
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_wdata_valid,
    input wire                      m_wdata_valid,
    input wire                      s_rd_valid,
    input wire                      s_rd_half,
    input wire [`SL_DFI_DATA_W-1:0] s_rd_data,
    input wire [    `SL_FOLD_W-1:0] s_rd_fold,
    input wire                      m_dec_valid,
    input wire [ `SL_ECC_RES_W-1:0] m_dec_result,
    input wire [`SL_ERR_SYND_W-1:0] m_dec_synd,
    input wire [    `SL_LINE_W-1:0] m_dec_data,
    input wire                      line_valid,
    input wire [    `SL_LINE_W-1:0] line_raw
);

  localparam DEC_LATENCY = 3;

  // Half order: 0 then 1, with any gap
  reg first_half_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) first_half_seen_reg <= 1'b0;
    else if (s_rd_valid) first_half_seen_reg <= ~s_rd_half;
  end

  a_half_order :
  assert property (@(posedge clk) disable iff (!rst_n) s_rd_valid |-> (s_rd_half == first_half_seen_reg))
  else $error("sl_ecc: read half %0d out of order", s_rd_half);

  // Encoder is one register
  a_enc_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_wdata_valid == $past(
      s_wdata_valid
  ))
  else $error("sl_ecc: m_wdata_valid does not follow s_wdata_valid by one cycle");

  // Decoder has a fixed latency from the second half
  reg [DEC_LATENCY-1:0] line_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) line_pipe_reg <= {DEC_LATENCY{1'b0}};
    else line_pipe_reg <= {line_pipe_reg[DEC_LATENCY-2:0], s_rd_valid & s_rd_half};
  end

  a_dec_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid == line_pipe_reg[DEC_LATENCY-1])
  else $error("sl_ecc: m_dec_valid is not the second half delayed by %0d cycles", DEC_LATENCY);

  a_dec_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid |-> !$isunknown(
      {m_dec_result, m_dec_synd}
  ))
  else $error("sl_ecc: unknown result or syndrome on a valid line");

  // The position field is 15 exactly when no common location was found
  a_dec_pos :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid |-> ((m_dec_synd[27:24] == 4'd15) == (m_dec_result == `SL_ECC_OK ||
                        m_dec_result == `SL_ECC_UE || m_dec_result == `SL_ECC_POISON)))
  else $error("sl_ecc: position field disagrees with the result");

  // A poisoned line has the poison syndromes in all eight codewords
  a_dec_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && m_dec_result == `SL_ECC_POISON |-> m_dec_synd == `SL_POISON_SYND)
  else $error("sl_ecc: poisoned result without the poison syndromes");

  a_dec_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid |-> (m_dec_result == `SL_ECC_OK || m_dec_result == `SL_ECC_CE ||
                       m_dec_result == `SL_ECC_UE || m_dec_result == `SL_ECC_MISADDR ||
                       m_dec_result == `SL_ECC_POISON))
  else $error("sl_ecc: result code outside the defined set");

  a_dec_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid |-> ((m_dec_synd[23:16] == 8'd0) == (m_dec_result == `SL_ECC_OK)))
  else $error("sl_ecc: codeword mask disagrees with the result");

  // Data against the raw line of the decision stage: a misaddressed or
  // uncorrectable line comes back unchanged, a corrected one differs only in
  // the data symbols of its located device
  reg [`SL_LINE_W-1:0] raw_reg;

  always @(posedge clk) begin
    if (line_valid) raw_reg <= line_raw;
  end

  wire [`SL_LINE_W-1:0] changed = m_dec_data ^ raw_reg;
  reg  [`SL_LINE_W-1:0] device_lanes;

  always @(*) begin : p_device_lanes
    integer cw;
    device_lanes = {`SL_LINE_W{1'b0}};
    for (cw = 0; cw < `SL_CW_PER_LINE; cw = cw + 1) begin
      if (m_dec_synd[27:24] >= 4'd2 && m_dec_synd[27:24] < 4'd10)
        device_lanes[cw*64+8*(m_dec_synd[27:24]-4'd2)+:8] = 8'hFF;
    end
  end

  a_dec_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && m_dec_result != `SL_ECC_CE |-> changed == {`SL_LINE_W{1'b0}})
  else $error("sl_ecc: a line that is not corrected comes back changed");

  a_dec_one_device :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && m_dec_result == `SL_ECC_CE |-> (changed & ~device_lanes) == {`SL_LINE_W{1'b0}})
  else $error("sl_ecc: a corrected line changes symbols outside its located device");

  // Syndromes of the line on the read port, from the code itself: position 0
  // and 1 are the check devices (lanes 8 and 9), 2 to 9 the data devices and
  // 10 to 14 the bytes of the fold address. A line whose erroneous codewords
  // all show a single error at one device is corrected in exactly that
  // device, and one whose codewords all show the same single error at one
  // virtual symbol is reported as misaddressed and left alone. Neither ever
  // gives the poison result. Other patterns are the decoder's to judge.
  localparam EXPECT_W = `SL_ECC_RES_W + 12 + `SL_LINE_W;

  // Expected decode of a line from the package model's syndromes, with the
  // flag in the top bit clear where the decoder is left to judge
  function automatic logic [EXPECT_W:0] expect_line(
      input image_t image, input bit [`SL_FOLD_W-1:0] fold0, input bit [`SL_FOLD_W-1:0] fold1);
    bit [7:0] c[SYMBOLS];
    bit [7:0] s1;
    bit [7:0] s2;
    bit [7:0] value[CODEWORDS];
    bit [7:0] first_value = '0;
    bit [7:0] mask = '0;
    int position;
    int common = -1;
    bit single = 1'b1;
    bit same_value = 1'b1;
    line_t data = image_data(image);

    for (int k = 0; k < CODEWORDS; k++) begin
      codeword_from_image(image, k, (k < `SL_CW_PER_HALF) ? fold0 : fold1, c);
      syndromes(c, s1, s2);
      value[k] = '0;
      if (s1 == '0 && s2 == '0) continue;
      mask[k]  = 1'b1;
      position = error_position(s1, s2);
      if (position < 0 || (common >= 0 && position != common)) begin
        single = 1'b0;
        continue;
      end
      value[k] = error_value(s1, position);
      if (common < 0) begin
        common = position;
        first_value = value[k];
      end else if (value[k] != first_value) begin
        same_value = 1'b0;
      end
    end

    if (mask == '0) return {1'b1, `SL_ECC_OK, 4'd15, mask, data};
    if (single && common < 10) begin
      if (common >= 2) for (int k = 0; k < CODEWORDS; k++) data[8*(8*k+common-2)+:8] ^= value[k];
      return {1'b1, `SL_ECC_CE, 4'(common), mask, data};
    end
    if (single && same_value && mask == 8'hFF)
      return {1'b1, `SL_ECC_MISADDR, 4'(common), mask, data};
    return {1'b0, `SL_ECC_OK, 4'd15, mask, data};
  endfunction

  logic [`SL_DFI_DATA_W-1:0] half0_lanes;
  logic [    `SL_FOLD_W-1:0] half0_fold;

  always @(posedge clk) begin
    if (s_rd_valid && !s_rd_half) begin
      half0_lanes <= s_rd_data;
      half0_fold  <= s_rd_fold;
    end
  end

  // Decoded only on the second half, then carried with the decoder's latency.
  // A line with unknown bits is left to the decoder, because the model's
  // two-state image would read them as zero.
  logic [DEC_LATENCY-1:0] expect_pipe;
  logic [EXPECT_W-1:0] expect_stage[DEC_LATENCY];

  always @(posedge clk) begin : p_expect
    logic [EXPECT_W:0] expected;
    expected = '0;
    if (s_rd_valid && s_rd_half && !$isunknown({s_rd_data, s_rd_fold, half0_lanes, half0_fold}))
      expected = expect_line({s_rd_data, half0_lanes}, half0_fold, s_rd_fold);

    if (!rst_n) expect_pipe <= '0;
    else expect_pipe <= {expect_pipe[DEC_LATENCY-2:0], expected[EXPECT_W]};
    expect_stage[0] <= expected[EXPECT_W-1:0];
    for (int i = 1; i < DEC_LATENCY; i++) expect_stage[i] <= expect_stage[i-1];
  end

  wire [`SL_ECC_RES_W-1:0] due_result = expect_stage[DEC_LATENCY-1][12+`SL_LINE_W+:`SL_ECC_RES_W];
  wire [3:0] due_pos = expect_stage[DEC_LATENCY-1][8+`SL_LINE_W+:4];
  wire [7:0] due_mask = expect_stage[DEC_LATENCY-1][`SL_LINE_W+:8];
  wire [`SL_LINE_W-1:0] due_data = expect_stage[DEC_LATENCY-1][0+:`SL_LINE_W];

  // The message prints sampled values, the ones the property judged
  a_dec_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && expect_pipe[DEC_LATENCY-1] |->
      m_dec_result == due_result && m_dec_synd[27:24] == due_pos && m_dec_synd[23:16] == due_mask &&
      m_dec_data == due_data)
  else
    $error(
        "sl_ecc: result %0d position %0d mask %h against the code's %0d, %0d, %h",
        $sampled(
            m_dec_result
        ),
        $sampled(
            m_dec_synd[27:24]
        ),
        $sampled(
            m_dec_synd[23:16]
        ),
        $sampled(
            due_result
        ),
        $sampled(
            due_pos
        ),
        $sampled(
            due_mask
        )
    );

endmodule
