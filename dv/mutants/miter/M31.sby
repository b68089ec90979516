# Miter of sl_rh and its M31 copy, k-induction with a state lemma. Sizes: 16
# banks (2 bank groups in place of 8), tracker tables of 2 entries in place
# of 16.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -DSL_BG_W=1 -DSL_BANK_W=4 -DSL_NUM_BANKS=16 -DSL_BANK_BG=2:2 -DSL_BANK_RANK=3 -DSL_MG_ENTRIES=2 -I. sl_rh.v sl_rh_raa.v sl_rh_mg.v sl_rh_vr.v sl_ram_1r1w.v sl_lowest_one.v sl_rh_mutant.v M31.sv --top sl_rh_miter
prep -top sl_rh_miter

[files]
gold/sl_defs.vh
gold/sl_rh.v
gold/sl_rh_raa.v
gold/sl_rh_mg.v
gold/sl_rh_vr.v
gold/sl_ram_1r1w.v
gold/sl_lowest_one.v
mutant/sl_rh_mutant.v
M31.sv
