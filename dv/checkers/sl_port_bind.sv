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
    .rd_check_clash(u_rd.u_burst.s0_check && u_rd.u_burst.s1_fresh_reg),
    .wr_check_clash(u_wr.u_burst.s0_check && u_wr.u_burst.s1_fresh_reg)
);
