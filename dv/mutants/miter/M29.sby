# Miter of sl_ref (full size) and its M29 copy, k-induction with state lemmas
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -I. sl_ref.v sl_ref_mutant.v M29.sv --top sl_ref_miter
prep -top sl_ref_miter

[files]
gold/sl_defs.vh
gold/sl_ref.v
mutant/sl_ref_mutant.v
M29.sv
