// Checker binding of row-hammer control
`include "sl_defs.vh"

bind sl_rh sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_rh sl_rh_chk u_rh_chk (
    .clk           (u_rst_view.clk_checked),
    .rst_n         (u_rst_view.rst_n_seen),
    .s_row_valid   (s_row_valid),
    .s_row_cmd     (s_row_cmd),
    .s_row_bank    ({s_row_rank, s_row_bg, s_row_ba}),
    .s_row_row     (s_row_row),
    .s_row_ab      (s_row_ab),
    .m_rfm_valid   (m_rfm_valid),
    .m_rfm_rank    (m_rfm_rank),
    .m_rfm_ba      (m_rfm_ba),
    .m_rfm_force   (m_rfm_force),
    .m_vr_valid    (m_vr_valid),
    .m_vr_bank     (m_vr_bank),
    .m_vr_hot      (m_vr_hot),
    .m_vr_row      (m_vr_row),
    .m_vr_done     (m_vr_done),
    .rh_act_hold   (rh_act_hold),
    .rh_agg_valid  (rh_agg_valid),
    .rh_agg_row    (rh_agg_row),
    .mit_charge    (mit_charge),
    .ref_soon      (ref_soon),
    .row_top       (row_top_reg),
    .cfg_en        (cfg_en),
    .cfg_imt       (cfg_rh[`SL_RH_CFG0_RAA_IMT]),
    .cfg_mmt       (cfg_rh[`SL_RH_CFG0_RAA_MMT]),
    .act_count     (u_raa.count_reg),
    .fin_valid     (fin_valid),
    .trig_valid    (trig_valid),
    .fin_waiting   (u_mg.fin_pend_reg),
    .fin_taken     (u_mg.fin_go),
    .trig_bank     (trig_bank),
    .tracker_check (u_mg.b_can_trig),
    .tracker_word  (u_mg.b_word_next),
    .tracker_thresh(u_mg.thresh_reg),
    .m_rfm_done    (m_rfm_done),
    .checks_on     (u_raa.en_reg && u_raa.imt_on_reg && u_raa.mmt_on_reg),
    .mmt_level     (u_raa.mmt_reg)
);
