# sl_qos at full size (six ports and the scrubber, 64-slot frame): free
# requests, releases, charges, register words, commit requests and reset;
# k-induction
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I. sl_qos.v sl_qos_occ.v sl_qos_bucket.v sl_qos_wrr.v qos_commit.sv --top sl_qos_fv
prep -top sl_qos_fv

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_qos.v
../../../rtl/sl_qos_occ.v
../../../rtl/sl_qos_bucket.v
../../../rtl/sl_qos_wrr.v
qos_lost.svh
qos_commit.sv
