-f dv/unit/sched/sched.f
dv/unit/sched_reload/tb_sched_reload.sv
