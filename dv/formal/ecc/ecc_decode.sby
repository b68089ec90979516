# sl_ecc at full size, decode stage: with the syndrome registers holding the
# syndromes of a failed device or of a wrong virtual symbol, the locator finds
# the position in every codeword with a non-zero syndrome, and with the slot
# registers holding those, the correction and decision logic give the
# expected result, position and corrected symbols. Each check is an
# implication over one combinational stage, so k = 1 proves it.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -DSL_ECC_DECODE_STAGE -I. sl_ecc.v sl_ecc_enc.v sl_ecc_dec.v ecc_line.sv --top sl_ecc_fv
prep -top sl_ecc_fv

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_ecc.v
../../../rtl/sl_ecc_enc.v
../../../rtl/sl_ecc_dec.v
ecc_line.sv
