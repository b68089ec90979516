# sl_repair_copy at full width with a map of five to seven row bits: one copy of
# a spared bank, a row to its staging row or a staging row back, with symbolic
# parameters, a symbolic watched line, free grants and free copy-write
# placements of lines in flight. A host request to the watched line is locked
# while it moves and otherwise goes where its data is. k-induction, with
# lemmas on the copy's parameters, its pointer and the window.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -I. sl_lowest_one.v sl_repair_spare.v sl_repair_copy.v repair_redirect.sv --top sl_repair_copy_fv
prep -top sl_repair_copy_fv

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_lowest_one.v
../../../rtl/sl_repair_spare.v
../../../rtl/sl_repair_copy.v
repair_redirect.sv
