// Bound checker of sl_ecc: valid pipelines and half order

`include "sl_defs.vh"

module sl_ecc_chk (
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
  localparam SYM_W = `SL_SYM_W;
  localparam BEAT_W = 4 * `SL_DEV_PER_SC;

  function automatic logic [SYM_W-1:0] gf_mul(input logic [SYM_W-1:0] a, input logic [SYM_W-1:0] b);
    logic [SYM_W-1:0] product = '0;
    logic [SYM_W-1:0] shifted = a;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) product = product ^ shifted;
      shifted = {shifted[SYM_W-2:0], 1'b0} ^ (shifted[SYM_W-1] ? 8'h1D : 8'h00);
    end
    return product;
  endfunction

  function automatic logic [SYM_W-1:0] alpha_pow(input int power);
    logic [SYM_W-1:0] value = 8'h01;
    for (int i = 0; i < power; i++) value = gf_mul(value, 8'h02);
    return value;
  endfunction

  // Position of the symbol of device dev
  function automatic int device_pos(input int dev);
    return (dev < `SL_DATA_DEV) ? dev + 2 : dev - `SL_DATA_DEV;
  endfunction

  // One codeword of a half: its single-error position (15 for none or more
  // than one) and value, and whether its syndromes are zero
  function automatic logic [12:0] locate(input logic [`SL_DFI_DATA_W-1:0] lanes,
                                         input logic [`SL_FOLD_W-1:0] fold, input int cw);
    logic [SYM_W-1:0] syndrome1 = '0;
    logic [SYM_W-1:0] syndrome2 = '0;
    logic [39:0] virt = 40'(fold);
    logic [SYM_W-1:0] symbol;
    for (int dev = 0; dev < `SL_DEV_PER_SC; dev++) begin
      symbol = {lanes[(2*cw+1)*BEAT_W+4*dev+:4], lanes[(2*cw)*BEAT_W+4*dev+:4]};
      syndrome1 = syndrome1 ^ gf_mul(symbol, alpha_pow(device_pos(dev)));
      syndrome2 = syndrome2 ^ gf_mul(symbol, alpha_pow(2 * device_pos(dev)));
    end
    for (int v = 0; v < 5; v++) begin
      syndrome1 = syndrome1 ^ gf_mul(virt[8*v+:8], alpha_pow(10 + v));
      syndrome2 = syndrome2 ^ gf_mul(virt[8*v+:8], alpha_pow(2 * (10 + v)));
    end
    if (syndrome1 == '0 && syndrome2 == '0) return {1'b1, 4'd15, 8'd0};
    if (syndrome1 != '0) begin
      for (int pos = 0; pos < 15; pos++) begin
        if (syndrome2 == gf_mul(syndrome1, alpha_pow(pos))) begin
          // the error value is the first syndrome over alpha^pos
          for (int value = 1; value < 256; value++) begin
            if (gf_mul(8'(value), alpha_pow(pos)) == syndrome1) return {1'b0, 4'(pos), 8'(value)};
          end
        end
      end
    end
    return {1'b0, 4'd15, 8'd0};
  endfunction

  logic [`SL_DFI_DATA_W-1:0] half0_lanes;
  logic [    `SL_FOLD_W-1:0] half0_fold;

  always @(posedge clk) begin
    if (s_rd_valid && !s_rd_half) begin
      half0_lanes <= s_rd_data;
      half0_fold  <= s_rd_fold;
    end
  end

  // Expected decode of the line whose second half is on the port
  logic                     expect_known;
  logic [`SL_ECC_RES_W-1:0] expect_result;
  logic [              3:0] expect_pos;
  logic [              7:0] expect_mask;
  logic [   `SL_LINE_W-1:0] expect_data;

  always_comb begin
    logic [12:0] found[`SL_CW_PER_LINE];
    logic [`SL_DFI_DATA_W-1:0] lanes;
    int pos;
    bit single;
    bit same_value;
    for (int cw = 0; cw < `SL_CW_PER_LINE; cw++) begin
      lanes = (cw < `SL_CW_PER_HALF) ? half0_lanes : s_rd_data;
      found[cw] =
          locate(lanes, (cw < `SL_CW_PER_HALF) ? half0_fold : s_rd_fold, cw % `SL_CW_PER_HALF);
      for (int dev = 0; dev < `SL_DATA_DEV; dev++) begin
        expect_data[cw*64+8*dev+:8] = {
          lanes[(2*(cw%`SL_CW_PER_HALF)+1)*BEAT_W+4*dev+:4],
          lanes[(2*(cw%`SL_CW_PER_HALF))*BEAT_W+4*dev+:4]
        };
      end
    end
    pos = 15;
    single = 1'b1;
    same_value = 1'b1;
    for (int cw = 0; cw < `SL_CW_PER_LINE; cw++) begin
      expect_mask[cw] = !found[cw][12];
      if (!found[cw][12]) begin
        if (found[cw][11:8] == 4'd15 || (pos != 15 && found[cw][11:8] != 4'(pos))) single = 1'b0;
        if (pos != 15 && found[cw][7:0] != found[0][7:0]) same_value = 1'b0;
        pos = int'(found[cw][11:8]);
      end
    end
    expect_known = 1'b0;
    expect_result = `SL_ECC_OK;
    expect_pos = 4'd15;
    if (expect_mask == '0) begin
      expect_known = 1'b1;
    end else if (single && pos < 10) begin
      expect_known  = 1'b1;
      expect_result = `SL_ECC_CE;
      expect_pos    = 4'(pos);
      for (int cw = 0; cw < `SL_CW_PER_LINE; cw++) begin
        if (expect_mask[cw] && pos >= 2) expect_data[cw*64+8*(pos-2)+:8] ^= found[cw][7:0];
      end
    end else if (single && same_value && expect_mask == 8'hFF) begin
      expect_known  = 1'b1;
      expect_result = `SL_ECC_MISADDR;
      expect_pos    = 4'(pos);
    end
  end

  // Carried to the output with the decoder's latency
  logic [DEC_LATENCY-1:0] expect_pipe;
  logic [`SL_ECC_RES_W+12+`SL_LINE_W-1:0] expect_stage[DEC_LATENCY];

  always @(posedge clk) begin
    if (!rst_n) expect_pipe <= '0;
    else expect_pipe <= {expect_pipe[DEC_LATENCY-2:0], s_rd_valid && s_rd_half && expect_known};
    expect_stage[0] <= {expect_result, expect_pos, expect_mask, expect_data};
    for (int i = 1; i < DEC_LATENCY; i++) expect_stage[i] <= expect_stage[i-1];
  end

  wire [`SL_ECC_RES_W-1:0] due_result = expect_stage[DEC_LATENCY-1][12+`SL_LINE_W+:`SL_ECC_RES_W];
  wire [3:0] due_pos = expect_stage[DEC_LATENCY-1][8+`SL_LINE_W+:4];
  wire [7:0] due_mask = expect_stage[DEC_LATENCY-1][`SL_LINE_W+:8];
  wire [`SL_LINE_W-1:0] due_data = expect_stage[DEC_LATENCY-1][0+:`SL_LINE_W];

  a_dec_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && expect_pipe[DEC_LATENCY-1] |->
      m_dec_result == due_result && m_dec_synd[27:24] == due_pos && m_dec_synd[23:16] == due_mask &&
      m_dec_data == due_data)
  else
    $error(
        "sl_ecc: result %0d position %0d mask %h against the code's %0d, %0d, %h",
        m_dec_result,
        m_dec_synd[27:24],
        m_dec_synd[23:16],
        due_result,
        due_pos,
        due_mask
    );

endmodule
