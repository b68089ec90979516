+incdir+rtl
+incdir+dv/unit
rtl/sl_repair_spare.v
rtl/sl_ras_log.v
rtl/sl_ras_scrub.v
rtl/sl_ras.v
dv/checkers/sl_ras_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_ras_bind.sv
dv/unit/ras/tb_sl_ras.sv
