// Coverage start hook on the top level and on each unit that a bench tests alone

bind sl_ddrc sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_amap sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_bank sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_csr sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_ecc sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_init sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_phy sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_port sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_qos sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_ras sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_ref sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_repair sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_rh sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_sched sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
bind sl_rtn_xbar sl_cov_reset_start u_cov_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
