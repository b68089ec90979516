-f rtl/sl_ddrc.f
+incdir+dv/tb
dv/tb/sl_tb_ecc_model.sv
dv/checkers/sl_amap_chk.sv
dv/checkers/sl_bank_chk.sv
dv/checkers/sl_csr_chk.sv
dv/checkers/sl_ecc_chk.sv
dv/checkers/sl_init_chk.sv
dv/checkers/sl_phy_chk.sv
dv/checkers/sl_port_chk.sv
dv/checkers/sl_qos_chk.sv
dv/checkers/sl_ras_chk.sv
dv/checkers/sl_ref_chk.sv
dv/checkers/sl_rh_chk.sv
dv/checkers/sl_rtn_xbar_chk.sv
dv/checkers/sl_sched_chk.sv
dv/checkers/sl_sched_rep_chk.sv
dv/checkers/sl_sched_wq_chk.sv
dv/checkers/sl_sched_xq_chk.sv
dv/checkers/sl_repair_chk.sv
dv/checkers/sl_repair_grant_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_amap_bind.sv
dv/checkers/sl_bank_bind.sv
dv/checkers/sl_csr_bind.sv
dv/checkers/sl_ecc_bind.sv
dv/checkers/sl_init_bind.sv
dv/checkers/sl_phy_bind.sv
dv/checkers/sl_port_bind.sv
dv/checkers/sl_qos_bind.sv
dv/checkers/sl_ras_bind.sv
dv/checkers/sl_ref_bind.sv
dv/checkers/sl_rh_bind.sv
dv/checkers/sl_rtn_xbar_bind.sv
dv/checkers/sl_sched_bind.sv
dv/checkers/sl_sched_rep_bind.sv
dv/checkers/sl_sched_wq_bind.sv
dv/checkers/sl_sched_xq_bind.sv
dv/checkers/sl_sched_tim_view.sv
dv/checkers/sl_sched_tim_bind.sv
dv/checkers/sl_repair_bind.sv
dv/checkers/sl_repair_grant_bind.sv
dv/checkers/sl_port_cov.sv
dv/checkers/sl_qos_cov.sv
dv/checkers/sl_ref_cov.sv
dv/checkers/sl_rh_cov.sv
dv/checkers/sl_sched_cov.sv
dv/checkers/sl_repair_cov.sv
dv/tb/sl_tb_ref_model.sv
dv/tb/sl_tb_axi_master.sv
dv/tb/sl_tb_apb_master.sv
dv/tb/sl_tb_ddr5_model.sv
dv/tb/sl_tb_dfi_cov.sv
dv/tb/sl_tb_wq_watch.sv
dv/tb/sl_tb_axi_cov.sv
dv/tb/tb_top.sv
