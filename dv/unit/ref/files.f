+incdir+rtl
rtl/sl_ref.v
dv/checkers/sl_ref_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_ref_bind.sv
dv/unit/ref/tb_sl_ref.sv
