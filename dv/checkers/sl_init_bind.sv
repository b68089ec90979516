// Bind of the initialization sequencer checker
bind sl_init sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_init sl_init_chk u_sl_init_chk (
    .clk         (u_rst_view.clk_checked),
    .rst_n       (u_rst_view.rst_n_seen),
    .ctrl_enable (ctrl_enable),
    .phy_ready   (phy_ready),
    .init_start  (init_start),
    .init_busy   (init_busy),
    .init_done   (init_done),
    .m_init_valid(m_init_valid),
    .m_init_cmd  (m_init_cmd)
);
