// Bind of the bank timing checker
bind sl_bank sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_bank sl_bank_chk u_sl_bank_chk (
    .clk         (u_rst_view.clk_checked),
    .rst_n       (u_rst_view.rst_n_seen),
    .s_row_valid (s_row_valid),
    .s_row_cmd   (s_row_cmd),
    .s_row_rank  (s_row_rank),
    .s_row_bg    (s_row_bg),
    .s_row_ba    (s_row_ba),
    .s_row_ab    (s_row_ab),
    .s_col_valid (s_col_valid),
    .s_col_cmd   (s_col_cmd),
    .s_col_rank  (s_col_rank),
    .s_col_bg    (s_col_bg),
    .s_col_ba    (s_col_ba),
    .bank_act_ok (bank_act_ok),
    .bank_rd_ok  (bank_rd_ok),
    .bank_wr_ok  (bank_wr_ok),
    .bank_pre_ok (bank_pre_ok),
    .group_ref_ok(group_ref_ok),
    .rank_ref_ok (rank_ref_ok),
    .bank_rd_near(bank_rd_near),
    .cfg_tim0    (cfg_tim0),
    .cfg_tim1    (cfg_tim1),
    .cfg_tim2    (cfg_tim2),
    .cfg_tim3    (cfg_tim3),
    .cfg_tim4    (cfg_tim4),
    .cfg_tim5    (cfg_tim5)
);
