# sl_ref with 8-bit timers (SL_T_LONG_W 8), two ranks: at the cap the request
# is forced. Symbolic constant settings, free frame, enable, self-refresh, done
# and reset; k-induction.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -DSL_T_LONG_W=8 -I. sl_ref.v ref_debit.sv --top sl_ref_fv
prep -top sl_ref_fv
chformal -remove c:a_debit0_cap c:a_debit1_cap

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_ref.v
ref_debit.sv
