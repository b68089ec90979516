# sl_rh at full size (64 banks, 10-bit counts): symbolic constant settings, free
# issue bus, done, ref_soon and reset; k-induction with the count lemma
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I. sl_rh.v sl_rh_raa.v sl_rh_mg.v sl_rh_vr.v sl_ram_1r1w.v sl_lowest_one.v rh_raa.sv --top sl_rh_fv
prep -top sl_rh_fv

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_rh.v
../../../rtl/sl_rh_raa.v
../../../rtl/sl_rh_mg.v
../../../rtl/sl_rh_vr.v
../../../rtl/sl_ram_1r1w.v
../../../rtl/sl_lowest_one.v
rh_raa.sv
