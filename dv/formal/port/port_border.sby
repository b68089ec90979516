# sizes: return buffer 16 lines (SL_RTN_DEPTH 16), ID_W 2, other port sizes full; read side idle
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSL_RTN_DEPTH=16 -DSL_RTN_SLOT_W=4 -I. sl_port.v sl_port_rd.v sl_port_wr.v sl_port_burst.v sl_port_fw.v sl_ram_1r1w.v port_fw_model.sv port_border.sv --top port_border
prep -top port_border

[files]
../../../rtl/sl_defs.vh
port_env.vh
../../../rtl/sl_port.v
../../../rtl/sl_port_rd.v
../../../rtl/sl_port_wr.v
../../../rtl/sl_port_burst.v
../../../rtl/sl_port_fw.v
../../../rtl/sl_ram_1r1w.v
port_fw_model.sv
port_border.sv
