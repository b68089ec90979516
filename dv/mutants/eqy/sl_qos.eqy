# Equivalence of sl_qos and a mutated copy: gold/ holds the product files,
# gate/ the same files with one mutant applied (dv/mutants/prove.sh lays both out)
[gold]
read_verilog -sv -Igold gold/sl_qos.v gold/sl_qos_occ.v gold/sl_qos_bucket.v gold/sl_qos_wrr.v
prep -top sl_qos
flatten
opt -full
opt_clean -purge

[gate]
read_verilog -sv -Igate gate/sl_qos.v gate/sl_qos_occ.v gate/sl_qos_bucket.v gate/sl_qos_wrr.v
prep -top sl_qos
flatten
opt -full
opt_clean -purge

# The sat strategy proved equal a mutant that changes an observable reset
# value, so the proof runs each partition through the formal engine instead
[strategy sby]
use sby
depth 6
engine smtbmc yices
