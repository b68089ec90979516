// Binds the register file checker into sl_csr

bind sl_csr sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_csr sl_csr_chk u_sl_csr_chk (
    .clk             (u_rst_view.clk_checked),
    .rst_n           (u_rst_view.rst_n_seen),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_pwdata    (s_apb_pwdata),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .init_start      (init_start),
    .log_pop         (log_pop),
    .log_ovf_clr     (log_ovf_clr),
    .ev_ce           (ev_ce),
    .ev_ue           (ev_ue),
    .ev_misaddr      (ev_misaddr),
    .ev_swb_drop     (ev_swb_drop),
    .ev_rd_unexp     (ev_rd_unexp),
    .ce_cnt_reg      (ce_cnt_reg),
    .ue_cnt_reg      (ue_cnt_reg),
    .misaddr_cnt_reg (misaddr_cnt_reg),
    .rd_unexp_cnt_reg(rd_unexp_cnt_reg),
    .swb_drop_cnt_reg(swb_drop_cnt_reg),
    .ctrl_enable     (ctrl_enable),
    .rep_req_valid   (rep_req_valid),
    .rep_spare_wr    (rep_spare_wr),
    .rep_ppr_res_wr  (rep_ppr_res_wr),
    .ev_poison       (ev_poison),
    .poison_cnt_reg  (poison_cnt_reg)
);
