-f rtl/sl_ddrc.f
+incdir+dv/tb
dv/tb/sl_tb_ecc_model.sv
dv/tb/sl_tb_ref_model.sv
dv/tb/sl_tb_axi_master.sv
dv/tb/sl_tb_apb_master.sv
dv/tb/sl_tb_ddr5_model.sv
dv/tb/tb_top.sv
