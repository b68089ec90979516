+incdir+rtl
+incdir+dv/unit
rtl/sl_csr.v
dv/checkers/sl_csr_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_csr_bind.sv
dv/unit/csr/tb_sl_csr.sv
