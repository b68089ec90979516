// Bind of the repair unit checker
`include "sl_defs.vh"

bind sl_repair sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_repair sl_repair_chk u_sl_repair_chk (
    .clk             (u_rst_view.clk_checked),
    .rst_n           (u_rst_view.rst_n_seen),
    .m_copy_valid    (m_copy_valid),
    .m_copy_ready    (m_copy_ready),
    .m_copy_sc       (m_copy_sc),
    .m_copy_bank     (m_copy_bank),
    .m_copy_row      (m_copy_row),
    .m_copy_col      (m_copy_col),
    .m_copy_slot     (m_copy_slot),
    .s_copy_done     (s_copy_done),
    .s_copy_done_slot(s_copy_done_slot),
    .m_lock_valid    (m_lock_valid),
    .m_lock_sc       (m_lock_sc),
    .m_lock_row      (m_lock_row),
    .m_lock_col      (m_lock_col),
    .m_copy_next_row (m_copy_next_row),
    .m_copy_next_col (m_copy_next_col),
    .m_spare_valid   (m_spare_valid),
    .m_spare_busy    (m_spare_busy),
    .m_spare_sel     (m_spare_sel),
    .m_redir_valid   (m_redir_valid),
    .m_redir_phase   (m_redir_phase),
    .m_ppr_hold      (m_ppr_hold),
    .m_ppr_start     (m_ppr_start),
    .s_ppr_quiet     (s_ppr_quiet),
    .state           (state_reg),
    .copy_done       (copy_done),
    .fifo_count      (fifo_count_reg),
    .sw_push         (sw_push),
    .auto_push       (auto_valid_reg),
    .track_ok        (u_track.s2_ok_reg),
    .track_hit       (u_track.hit_any),
    .track_valid     (u_track.valid_reg),
    .track_idx       (u_track.s2_idx_reg),
    .pop             (pop),
    .req_valid       (req_valid)
);
