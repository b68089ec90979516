+incdir+rtl
rtl/sl_lowest_one.v
rtl/sl_repair_spare.v
rtl/sl_repair_track.v
rtl/sl_repair_copy.v
rtl/sl_repair.v
dv/checkers/sl_repair_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_repair_bind.sv
dv/checkers/sl_repair_cov.sv
dv/unit/repair/tb_sl_repair.sv
