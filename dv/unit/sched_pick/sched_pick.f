-f dv/unit/sched/sched.f
dv/unit/sched_pick/tb_sched_pick.sv
