// Binding of the scheduler's age-cap checker
bind sl_sched sl_sched_age_chk u_sched_age_chk (
    .clk       (u_rst_view.clk_checked),
    .rst_n     (u_rst_view.rst_n_seen),
    .rq_valid  (u_rq.valid_reg),
    .rq_stream (u_rq.stream_reg),
    .rq_aged   (u_rq.aged_reg),
    .rq_retried(u_rq.retried_reg),
    .rq_state  (u_rq.state_reg),
    .cfg_sched0(cfg_sched0),
    .cfg_sched1(cfg_sched1),
    .cfg_sched2(cfg_sched2),
    .cfg_tim4  (cfg_tim4)
);
