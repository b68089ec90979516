// Bind of the DFI-style port checker
bind sl_phy sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_phy sl_phy_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .CNT_W     (FIFO_CNT_W)
) u_sl_phy_chk (
    .clk               (u_rst_view.clk_checked),
    .rst_n             (u_rst_view.rst_n_seen),
    .ctrl_enable       (ctrl_enable),
    .s_row_valid       (s_row_valid),
    .s_init_valid      (s_init_valid),
    .m_dfi_cmd0_valid  (m_dfi_cmd0_valid),
    .m_dfi_cmd0_cmd    (m_dfi_cmd0_cmd),
    .m_dfi_cmd0_cs     (m_dfi_cmd0_cs),
    .m_dfi_cmd0_bg     (m_dfi_cmd0_bg),
    .m_dfi_cmd0_ba     (m_dfi_cmd0_ba),
    .m_dfi_cmd0_addr   (m_dfi_cmd0_addr),
    .m_dfi_cmd0_ab     (m_dfi_cmd0_ab),
    .m_dfi_cmd0_payload(m_dfi_cmd0_payload),
    .m_dfi_cmd1_valid  (m_dfi_cmd1_valid),
    .m_dfi_cmd1_cmd    (m_dfi_cmd1_cmd),
    .m_dfi_cmd1_cs     (m_dfi_cmd1_cs),
    .m_dfi_cmd1_bg     (m_dfi_cmd1_bg),
    .m_dfi_cmd1_ba     (m_dfi_cmd1_ba),
    .m_dfi_cmd1_addr   (m_dfi_cmd1_addr),
    .m_dfi_wrdata_en   (m_dfi_wrdata_en),
    .rd_issue          (s_col_valid && (s_col_cmd == `SL_CMD_RD)),
    .fifo_pop          (fifo_pop),
    .fifo_count        (count_reg),
    .gather_half       (half_reg),
    .gather_valid      (rddata_valid_reg)
);
