// Binds the grant checker of the repair state into every sl_qos

bind sl_qos sl_repair_grant_chk u_sl_repair_grant_chk (
    .*,
    .clk  (u_rst_view.clk_checked),
    .rst_n(u_rst_view.rst_n_seen)
);
