-f dv/unit/sched/sched.f
dv/unit/sched_order_reset/tb_sched_order_reset.sv
