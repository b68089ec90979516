# sl_ref with 8-bit timers (SL_T_LONG_W 8), two ranks: the debit never passes
# its cap while the scheduler answers a forced request within a symbolic latency
# that tREFI covers eight times. Symbolic constant settings, free frame, enable,
# self-refresh and reset. Bounded check to 70 cycles, which reaches a debit of 2
# at the shortest tREFI the assumptions allow (33); PDR found no invariant.
[options]
mode bmc
depth 70

[engines]
abc bmc3

[script]
read_slang --no-implicit-memories -DSL_T_LONG_W=8 -DSL_REF_CAP_ENV -I. sl_ref.v ref_debit.sv --top sl_ref_fv
prep -top sl_ref_fv
chformal -remove c:a_forced_at_cap

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_ref.v
ref_debit.sv
