# sl_ecc at full size, syndrome stage: a line with symbolic data, fold address
# and a read gap of 0 or 1 cycle before each half, written by the encoder and
# read back clean, with one failed device (any value per codeword) or with one
# wrong virtual symbol, gives the syndromes of the error alone. abc first
# collapses the logic of the check to BDDs, which cancels the data and address
# terms of the code exactly; the SAT solvers behind smtbmc cannot do that in
# time.
[options]
mode prove
depth 11

[engines]
smtbmc yices

[script]
read_slang --unroll-limit 100000 -DSL_ECC_SYNDROME_STAGE -I. sl_ecc.v sl_ecc_enc.v sl_ecc_dec.v ecc_line.sv --top sl_ecc_fv
prep -top sl_ecc_fv
flatten
opt_clean
select -set cone c:a_syndrome %ci*:-$dff,$dffe,$sdff,$sdffe,$sdffce c:a_syndrome %d
techmap @cone
techmap t:$alu t:$macc
select -set cone c:a_syndrome %ci*:-$dff,$dffe,$sdff,$sdffe,$sdffce,$_DFF_P_,$_DFFE_PP_,$_SDFF_PP0_,$_SDFFE_PP0P_ c:a_syndrome %d
abc -script bdd.abc @cone
opt_clean

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_ecc.v
../../../rtl/sl_ecc_enc.v
../../../rtl/sl_ecc_dec.v
ecc_line.sv
bdd.abc
