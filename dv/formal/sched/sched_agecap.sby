# Bounded check (induction open, see the known issues). Sizes: read queue 8 (SL_RQ_DEPTH 8), write queue 4 (SL_WQ_DEPTH 4), tag 4 bits, lines on 2 banks x 2 rows x 2 columns, maintenance tied off, every command legal, STREAM_CAP 0 and the smallest timing values. The 13-cycle bound can first fail at 18 cycles, and the check runs one cycle past it.
# memory_map and techmap let abc take the model, and setundef covers the x bits of variable part-selects.
# The smtbmc replay of an abc trace stops on the mapped decode queue (memory not found), so it is off; a counterexample still ends the run in FAIL.
# A counterexample can still be read back: yosys-witness aiw2yw turns engine_0/trace.aiw into a witness, which the sim command of Yosys replays on model/design_prep.il into a VCD.
[options]
mode bmc
depth 19
aigsmt none

[engines]
abc bmc3

[script]
read_slang -DSL_RQ_DEPTH=8 -DSL_RQ_IDX_W=3 -DSL_RQ_CNT_W=4 -DSL_WQ_DEPTH=4 -DSL_WQ_IDX_W=2 -DSL_WQ_CNT_W=3 -DSL_TAG_W=4 -DSL_TAG_RMW=3 -I. sl_lowest_one.v sl_sched.v sl_sched_age_pick.v sl_sched_maint.v sl_sched_pick.v sl_sched_rq.v sl_sched_rtn.v sl_sched_wbuf.v sl_sched_wq.v sl_sched_xq.v sl_ram_1r1w.v sched_agecap.sv --top sched_agecap
prep -top sched_agecap
flatten
memory_map -formal
techmap
opt -fast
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
sched_agecap.sv
