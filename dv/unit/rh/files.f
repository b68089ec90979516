+incdir+rtl
rtl/sl_ram_1r1w.v
rtl/sl_rh_raa.v
rtl/sl_rh_mg.v
rtl/sl_lowest_one.v
rtl/sl_rh_vr.v
rtl/sl_rh.v
dv/checkers/sl_rh_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_rh_bind.sv
dv/unit/rh/tb_sl_rh.sv
