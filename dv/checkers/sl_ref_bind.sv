// Bind of the refresh request checker
bind sl_ref sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_ref sl_ref_chk u_sl_ref_chk (
    .clk         (u_rst_view.clk_checked),
    .rst_n       (u_rst_view.rst_n_seen),
    .m_ref_valid (m_ref_valid),
    .m_ref_cmd   (m_ref_cmd),
    .m_ref_ab    (m_ref_ab),
    .m_ref_rank  (m_ref_rank),
    .m_ref_ba    (m_ref_ba),
    .m_ref_force (m_ref_force),
    .m_ref_done  (m_ref_done),
    .sb_mode     (sb_mode),
    .fit         (fit),
    .debit0      (debit_reg[0]),
    .debit1      (debit_reg[1]),
    .floor_level (floor_reg),
    .sr_state0   (sr_state_reg[0]),
    .sr_state1   (sr_state_reg[1]),
    .rank_used   (rank_used),
    .sr_active   (sr_active),
    .cap_level   (cap_reg),
    .refreshing  (refreshing),
    .window_left (window_left_reg),
    .rfc1        (rfc1),
    .refi_level  (refi),
    .quiesce_hold(quiesce_hold),
    .ref_hold    (ref_hold),
    .rfm_pend    (rfm_pend),
    .soon        ({soon_set[1], soon_set[0]}),
    .settings    ({cfg_ref_cfg, cfg_ref_window, cfg_tim4, cfg_tim5, cfg_tim6, cfg_map_cfg})
);
