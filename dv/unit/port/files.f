+incdir+rtl
+incdir+dv/unit
rtl/sl_ram_1r1w.v
rtl/sl_port_burst.v
rtl/sl_port_fw.v
rtl/sl_port_rd.v
rtl/sl_port_wr.v
rtl/sl_port.v
dv/checkers/sl_port_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_port_bind.sv
dv/unit/port/tb_sl_port.sv
