# sl_ecc at full size, from the syndrome registers to the outputs: the same
# line and errors, with the syndrome, locator and decision logic cut and set
# to the values that ecc_syndrome and ecc_decode prove. A clean line returns
# OK, a failed device is corrected (CE, data returned, its position and
# codeword mask reported), a wrong virtual symbol is reported as MISADDR with
# nothing corrected, and the result appears exactly three cycles after the
# second half with its tag and fold address.
[options]
mode prove
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -I. sl_ecc.v sl_ecc_enc.v sl_ecc_dec.v ecc_line.sv --top sl_ecc_fv
prep -top sl_ecc_fv
flatten
cutpoint w:*u_dec.syn_s1 w:*u_dec.syn_s2 w:*u_dec.loc_nonzero w:*u_dec.loc_found w:*u_dec.loc_pos w:*u_dec.corrected w:*u_dec.result w:*u_dec.report_pos
opt_clean

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_ecc.v
../../../rtl/sl_ecc_enc.v
../../../rtl/sl_ecc_dec.v
ecc_line.sv
