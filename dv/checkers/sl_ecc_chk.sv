// Bound checker of sl_ecc: valid pipelines and half order

`include "sl_defs.vh"

module sl_ecc_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_wdata_valid,
    input wire                      m_wdata_valid,
    input wire                      s_rd_valid,
    input wire                      s_rd_half,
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

endmodule
