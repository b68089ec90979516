+incdir+rtl
+incdir+dv/unit
rtl/sl_repair_spare.v
rtl/sl_amap.v
dv/checkers/sl_amap_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_amap_bind.sv
dv/unit/amap/tb_sl_amap.sv
