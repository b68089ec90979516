+incdir+rtl
-work ram_behav
rtl/sl_ram_1r1w.v
-work ram_macro
dv/unit/ram/ram_macros_on.v
rtl/sl_ram_1r1w.v
-f dv/macros/macros.f
-work work
dv/unit/ram/tb_sl_ram_pair.sv
dv/unit/ram/tb_sl_ram.sv
