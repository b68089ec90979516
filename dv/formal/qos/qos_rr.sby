# sl_qos_wrr alone: free eligibility, hold requests, decisions, weights and
# commits; k-induction
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. sl_qos_wrr.v qos_rr.sv --top sl_qos_wrr_fv
prep -top sl_qos_wrr_fv

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_qos_wrr.v
qos_lost.svh
qos_rr.sv
