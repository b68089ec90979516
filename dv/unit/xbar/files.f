+incdir+rtl
+incdir+dv/unit
rtl/sl_rtn_xbar.v
dv/checkers/sl_rtn_xbar_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_rtn_xbar_bind.sv
dv/unit/xbar/tb_sl_xbar.sv
