-f dv/unit/sched/files.f
+incdir+dv/verilator
dv/verilator/tb_sl_sched_replay.sv
