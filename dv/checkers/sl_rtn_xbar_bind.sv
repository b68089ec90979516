// Return crossbar checker binding

bind sl_rtn_xbar sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_rtn_xbar sl_rtn_xbar_chk u_sl_rtn_xbar_chk (
    .*,
    .clk  (u_rst_view.clk_checked),
    .rst_n(u_rst_view.rst_n_seen)
);
