+incdir+rtl
rtl/sl_qos_bucket.v
rtl/sl_qos_occ.v
rtl/sl_qos_wrr.v
rtl/sl_qos.v
dv/checkers/sl_qos_chk.sv
dv/checkers/sl_repair_grant_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_qos_bind.sv
dv/checkers/sl_repair_grant_bind.sv
dv/unit/qos/tb_sl_qos.sv
