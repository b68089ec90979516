// Binds the ECC checker into every sl_ecc instance

bind sl_ecc sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_ecc sl_ecc_chk u_sl_ecc_chk (
    .clk          (u_rst_view.clk_checked),
    .rst_n        (u_rst_view.rst_n_seen),
    .s_wdata_valid(s_wdata_valid),
    .m_wdata_valid(m_wdata_valid),
    .s_rd_valid   (s_rd_valid),
    .s_rd_half    (s_rd_half),
    .s_rd_data    (s_rd_data),
    .s_rd_fold    (s_rd_fold),
    .m_dec_valid  (m_dec_valid),
    .m_dec_result (m_dec_result),
    .m_dec_synd   (m_dec_synd),
    .m_dec_data   (m_dec_data),
    .line_valid   (u_dec.line_valid_reg),
    .line_raw     (u_dec.slot_data_reg)
);
