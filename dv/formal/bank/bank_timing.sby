# sl_bank with 3-bit timing counters (SL_T_W 3, SL_T_LONG_W 3) and 16 banks
# (2 ranks, 2 bank groups in place of 8, 4 banks): symbolic constant timing
# set and target bank, free commands to every other bank. Unit and shadow
# forget within 8 cycles, so k-induction closes at k = 12.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSL_T_W=3 -DSL_T_LONG_W=3 -DSL_BG_W=1 -DSL_BANK_W=4 -DSL_NUM_BANKS=16 -DSL_BANK_BG=2:2 -DSL_BANK_RANK=3 -I. sl_bank.v sl_bank_cnt.v bank_timing.sv --top sl_bank_fv
prep -top sl_bank_fv

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_bank.v
../../../rtl/sl_bank_cnt.v
bank_timing.sv
