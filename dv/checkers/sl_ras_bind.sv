// Bind of the reliability unit checker
`include "sl_defs.vh"

bind sl_ras sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_ras sl_ras_chk #(
    .QCNT_W(QCNT_W),
    .OUT_W (`SL_RQ_CNT_W + 2),
    .DROP_W(DROP_W)
) u_sl_ras_chk (
    .clk               (u_rst_view.clk_checked),
    .rst_n             (u_rst_view.rst_n_seen),
    .s_err_valid       (s_err_valid),
    .s_err_type        (s_err_type),
    .s_scrub_done      (s_scrub_done),
    .s_swb_drop        (s_swb_drop),
    .m_scrub_valid     (m_scrub_valid),
    .m_scrub_ready     (m_scrub_ready),
    .m_scrub_sc        (m_scrub_sc),
    .m_scrub_bank      (m_scrub_bank),
    .m_scrub_row       (m_scrub_row),
    .m_scrub_col       (m_scrub_col),
    .ev_ce             (ev_ce),
    .ev_ue             (ev_ue),
    .ev_misaddr        (ev_misaddr),
    .ev_poison         (ev_poison),
    .m_event_valid     (m_event_valid),
    .m_event_type      (m_event_type),
    .scrub_beyond      (u_scrub.beyond),
    .scrub_reserve_on  (scrub_reserve_on),
    .scrub_reserve_base(scrub_reserve_base),
    .ev_log_ovf        (ev_log_ovf),
    .ev_scrub_pass     (ev_scrub_pass),
    .log_count         (log_count),
    .log_ovf           (log_ovf),
    .log_pop           (log_pop),
    .queue_count       (q_count_reg),
    .queue_pop         (q_pop),
    .scrub_out         (u_scrub.out_reg),
    .scrub_en          (u_scrub.en_reg),
    .drop_count        (drop_count_reg)
);
