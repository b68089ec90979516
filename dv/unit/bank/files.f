+incdir+rtl
+incdir+dv/unit
rtl/sl_bank_cnt.v
rtl/sl_bank.v
dv/checkers/sl_bank_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_bank_bind.sv
dv/unit/bank/tb_sl_bank.sv
