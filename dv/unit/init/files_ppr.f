+incdir+rtl
rtl/sl_init.v
dv/checkers/sl_init_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_init_bind.sv
dv/unit/init/tb_sl_init_ppr.sv
