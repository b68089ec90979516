// AXI port checker binding

bind sl_port sl_rst_view u_rst_view (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_seen (),
    .clk_checked()
);

bind sl_port sl_port_chk #(
    .ID_W(ID_W)
) u_sl_port_chk (
    .*,
    .clk           (u_rst_view.clk_checked),
    .rst_n         (u_rst_view.rst_n_seen),
    .rbuf_read     (u_rd.ram_rd0 || u_rd.ram_rd1),
    .rbuf_read_slot(u_rd.rw_slot_reg),
    .rbuf_free     (u_rd.free_now),
    .rbuf_free_ptr (u_rd.free_ptr_reg),
    .rbuf_used     (u_rd.used),
    .rd_line_ready (u_rd.sp_active_reg),
    .rd_want       (u_rd.rd_want),
    .rec_room      (u_rd.desc_room),
    .rec_count     (u_rd.d_count_reg),
    .rec_head      (u_rd.d_rd_ptr_reg),
    .rec_decerr    (u_rd.d_decerr_reg),
    .rd_check_clash(u_rd.u_burst.s0_check && u_rd.u_burst.s1_fresh_reg),
    .wr_check_clash(u_wr.u_burst.s0_check && u_wr.u_burst.s1_fresh_reg),
    .ws_active     (u_wr.ws_active_reg),
    .ws_last       (u_wr.ws_last_reg),
    .ws_left       (u_wr.ws_left_reg),
    .ws_line       (u_wr.ws_line_reg),
    .ws_line_next  (u_wr.ws_line_next_reg),
    .ws_fixed      (u_wr.ws_fixed_reg),
    .ws_wrap       (u_wr.ws_wrap_reg),
    .ws_lmask      (u_wr.ws_lmask_reg)
);
