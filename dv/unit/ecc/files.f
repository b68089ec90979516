+incdir+rtl
+incdir+dv/unit
rtl/sl_ecc_enc.v
rtl/sl_ecc_dec.v
rtl/sl_ecc.v
dv/tb/sl_tb_ecc_model.sv
dv/checkers/sl_ecc_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_ecc_bind.sv
dv/unit/ecc/tb_sl_ecc.sv
