+incdir+rtl
rtl/sl_amap.v
rtl/sl_bank.v
rtl/sl_bank_cnt.v
rtl/sl_csr.v
rtl/sl_ecc.v
rtl/sl_ecc_dec.v
rtl/sl_ecc_enc.v
rtl/sl_init.v
rtl/sl_lowest_one.v
rtl/sl_phy.v
rtl/sl_port.v
rtl/sl_port_burst.v
rtl/sl_port_fw.v
rtl/sl_port_rd.v
rtl/sl_port_wr.v
rtl/sl_qos.v
rtl/sl_qos_bucket.v
rtl/sl_qos_occ.v
rtl/sl_qos_wrr.v
rtl/sl_ras.v
rtl/sl_ras_log.v
rtl/sl_ras_scrub.v
rtl/sl_repair.v
rtl/sl_repair_copy.v
rtl/sl_repair_spare.v
rtl/sl_repair_track.v
rtl/sl_ram_1r1w.v
rtl/sl_ref.v
rtl/sl_rh.v
rtl/sl_rh_mg.v
rtl/sl_rh_raa.v
rtl/sl_rh_vr.v
rtl/sl_rtn_xbar.v
rtl/sl_sched.v
rtl/sl_sched_age_pick.v
rtl/sl_sched_maint.v
rtl/sl_sched_pick.v
rtl/sl_sched_rq.v
rtl/sl_sched_rtn.v
rtl/sl_sched_wbuf.v
rtl/sl_sched_wq.v
rtl/sl_sched_xq.v
rtl/sl_sync.v
rtl/sl_ddrc.v
