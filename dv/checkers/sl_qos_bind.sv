// Binds the arbiter checker into every sl_qos

bind sl_qos sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_qos sl_qos_chk u_sl_qos_chk (
    .clk           (u_rst_view.clk_checked),
    .rst_n         (u_rst_view.rst_n_seen),
    .ctrl_enable   (ctrl_enable),
    .grant         (grant),
    .tokens_ok     (tokens_ok),
    .ptr_last      (ptr_last),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready),
    .s_req_write   (s_req_write),
    .s_req_sc      (s_req_sc),
    .s_req_bank    (s_req_bank),
    .s_req_row     (s_req_row),
    .s_req_col     (s_req_col),
    .s_req_slot    (s_req_slot),
    .s_req_mask    (s_req_mask),
    .s_req_data    (s_req_data),
    .s_scrub_valid (s_scrub_valid),
    .s_scrub_ready (s_scrub_ready),
    .s_scrub_sc    (s_scrub_sc),
    .s_scrub_bank  (s_scrub_bank),
    .s_scrub_row   (s_scrub_row),
    .s_scrub_col   (s_scrub_col),
    .m_ins_valid   (m_ins_valid),
    .wr_admit      (wr_admit),
    .rq_occupancy  (rq_occupancy),
    .wq_occupancy  (wq_occupancy),
    .rq_total      (rq_total),
    .wq_total      (wq_total),
    .rq_limit      (rq_limit_reg),
    .wq_limit      (wq_limit_reg),
    .rd_held       (rd_held),
    .wr_held       (wr_held),
    .qos_commit_req(qos_commit_req),
    .qos_commit_ack(qos_commit_ack),
    .ptr_last_copy (ptr_last_reg)
);
