// Chipkill codec of one subchannel: encoder on the write path, decoder on the read path

`include "sl_defs.vh"

module sl_ecc (
    input wire clk,
    input wire rst_n,

    // Encoder, one cycle
    input  wire                      s_wdata_valid,
    input  wire                      s_wdata_half,
    input  wire [    `SL_HALF_W-1:0] s_wdata,
    input  wire [    `SL_FOLD_W-1:0] s_wdata_fold,
    input  wire                      s_wdata_poison,
    output wire                      m_wdata_valid,
    output wire [`SL_DFI_DATA_W-1:0] m_wdata,

    // Decoder, whole lines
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

  sl_ecc_enc u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_wdata_valid (s_wdata_valid),
      .s_wdata_half  (s_wdata_half),
      .s_wdata       (s_wdata),
      .s_wdata_fold  (s_wdata_fold),
      .s_wdata_poison(s_wdata_poison),
      .m_wdata_valid (m_wdata_valid),
      .m_wdata       (m_wdata)
  );

  sl_ecc_dec u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_rd_valid  (s_rd_valid),
      .s_rd_half   (s_rd_half),
      .s_rd_data   (s_rd_data),
      .s_rd_tag    (s_rd_tag),
      .s_rd_fold   (s_rd_fold),
      .m_dec_valid (m_dec_valid),
      .m_dec_tag   (m_dec_tag),
      .m_dec_data  (m_dec_data),
      .m_dec_result(m_dec_result),
      .m_dec_synd  (m_dec_synd),
      .m_dec_fold  (m_dec_fold)
  );

endmodule
