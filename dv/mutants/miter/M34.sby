# Miter of sl_repair_track (full size) and its M34 copy, k-induction with a state lemma
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -I. sl_repair_track.v sl_lowest_one.v sl_repair_track_mutant.v M34.sv --top sl_repair_track_miter
prep -top sl_repair_track_miter

[files]
gold/sl_defs.vh
gold/sl_repair_track.v
gold/sl_lowest_one.v
mutant/sl_repair_track_mutant.v
M34.sv
