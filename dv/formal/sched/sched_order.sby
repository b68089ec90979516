# Bounded check (induction open, see the known issues). Sizes: read queue 8 (SL_RQ_DEPTH 8), write queue 4 (SL_WQ_DEPTH 4), tag 4 bits, lines on 2 banks x 2 rows x 2 columns, maintenance tied off
[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -DSL_RQ_DEPTH=8 -DSL_RQ_IDX_W=3 -DSL_RQ_CNT_W=4 -DSL_WQ_DEPTH=4 -DSL_WQ_IDX_W=2 -DSL_WQ_CNT_W=3 -DSL_TAG_W=4 -DSL_TAG_RMW=3 -I. sl_lowest_one.v sl_sched.v sl_sched_age_pick.v sl_sched_maint.v sl_sched_pick.v sl_sched_rq.v sl_sched_rtn.v sl_sched_wbuf.v sl_sched_wq.v sl_sched_xq.v sl_ram_1r1w.v sched_order.sv --top sched_order
prep -top sched_order
setundef -anyseq

[files]
../../../rtl/sl_defs.vh
../../../rtl/sl_lowest_one.v
../../../rtl/sl_sched.v
../../../rtl/sl_sched_age_pick.v
../../../rtl/sl_sched_maint.v
../../../rtl/sl_sched_pick.v
../../../rtl/sl_sched_rq.v
../../../rtl/sl_sched_rtn.v
../../../rtl/sl_sched_wbuf.v
../../../rtl/sl_sched_wq.v
../../../rtl/sl_sched_xq.v
../../../rtl/sl_ram_1r1w.v
sched_ports.svh
sched_env.svh
sched_inv.svh
sched_order.sv
