# sl_ref with 8-bit timers (SL_T_LONG_W 8), two ranks: the debit never passes
# its cap while the scheduler answers a forced request within a symbolic latency
# that tREFI covers eight times. Symbolic constant settings, free frame, enable,
# self-refresh and reset; PDR.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -DSL_T_LONG_W=8 -DSL_REF_CAP_ENV -I. sl_ref.v ref_debit.sv --top sl_ref_fv
prep -top sl_ref_fv
chformal -remove c:a_forced_at_cap

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_ref.v
ref_debit.sv
