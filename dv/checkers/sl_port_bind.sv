// AXI port checker binding

bind sl_port sl_port_chk #(
    .ID_W(ID_W)
) u_sl_port_chk (
    .*,
    .rbuf_read     (u_rd.ram_rd0 || u_rd.ram_rd1),
    .rbuf_read_slot(u_rd.rw_slot_reg),
    .rd_check_clash(u_rd.u_burst.s0_check && u_rd.u_burst.s1_fresh_reg),
    .wr_check_clash(u_wr.u_burst.s0_check && u_wr.u_burst.s1_fresh_reg)
);
