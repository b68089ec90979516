+incdir+rtl
+incdir+dv/unit/sched
rtl/sl_ram_1r1w.v
rtl/sl_lowest_one.v
rtl/sl_sched_age_pick.v
rtl/sl_sched_rq.v
rtl/sl_sched_wq.v
rtl/sl_sched_xq.v
rtl/sl_sched_wbuf.v
rtl/sl_sched_rtn.v
rtl/sl_sched_maint.v
rtl/sl_sched_pick.v
rtl/sl_sched.v
dv/checkers/sl_sched_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_sched_bind.sv
dv/checkers/sl_sched_tim_view.sv
dv/checkers/sl_sched_tim_reset_bind.sv
dv/checkers/sl_sched_rep_chk.sv
dv/checkers/sl_sched_wq_chk.sv
dv/checkers/sl_sched_xq_chk.sv
dv/checkers/sl_sched_rep_bind.sv
dv/checkers/sl_sched_wq_bind.sv
dv/checkers/sl_sched_xq_bind.sv
dv/checkers/sl_repair_cov.sv
dv/unit/sched/tb_sl_sched.sv
