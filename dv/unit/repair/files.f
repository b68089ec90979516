+incdir+rtl
rtl/sl_lowest_one.v
rtl/sl_repair_spare.v
rtl/sl_repair_track.v
rtl/sl_repair_copy.v
rtl/sl_repair.v
dv/unit/repair/tb_sl_repair.sv
