+define+SL_TB_NO_CHECKERS
+incdir+dv/tb
dv/tb/sl_tb_ecc_model.sv
dv/tb/sl_tb_ref_model.sv
dv/tb/sl_tb_axi_master.sv
dv/tb/sl_tb_apb_master.sv
dv/tb/sl_tb_ddr5_model.sv
dv/tb/sl_tb_dfi_cov.sv
dv/tb/sl_tb_wq_watch.sv
dv/tb/sl_tb_axi_cov.sv
dv/tb/tb_top.sv
dv/netlist/sl_ddrc_known_chk.sv
dv/netlist/sl_ddrc_known_bind.sv
