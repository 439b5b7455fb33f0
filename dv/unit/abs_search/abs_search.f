rtl/common/vt_pkg.sv
rtl/vt_sched/vt_sched_pkg.sv
rtl/vt_sched/vt_sched_abs_div.sv
rtl/vt_sched/vt_sched_abs_search.sv
dv/unit/abs_search/tb_abs_search.sv
