rtl/common/vt_pkg.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
rtl/common/vt_fifo.sv
rtl/vt_sched/vt_sched_pkg.sv
rtl/vt_sched/vt_sched_cmd.sv
rtl/vt_sched/vt_sched_sweep.sv
rtl/vt_sched/vt_sched_queue.sv
rtl/vt_sched/vt_sched_pick.sv
rtl/vt_sched/vt_sched_len.sv
rtl/vt_sched/vt_sched_gen.sv
rtl/vt_sched/vt_sched_regen.sv
rtl/vt_sched/vt_sched_tconv.sv
rtl/vt_sched/vt_sched_timed.sv
rtl/vt_sched/vt_sched_cfg_ram.sv
rtl/vt_sched/vt_sched_gen_state.sv
rtl/vt_sched/vt_sched_com_state.sv
rtl/vt_sched/vt_sched_release.sv
rtl/vt_sched/vt_sched_abs_pkg.sv
rtl/vt_sched/vt_sched_abs_div.sv
rtl/vt_sched/vt_sched_abs_search.sv
rtl/vt_sched/vt_sched_abs_count.sv
rtl/vt_sched/vt_sched_abs_pick.sv
rtl/vt_sched/vt_sched_abs_keys.sv
rtl/vt_sched/vt_sched_abs_com.sv
rtl/vt_sched/vt_sched_abs_bound.sv
rtl/vt_sched/vt_sched_abs.sv
rtl/vt_sched/vt_sched_exec.sv
rtl/vt_sched/vt_sched_stream_state.sv
rtl/vt_sched/vt_sched.sv
dv/unit/sched/tb_sched.sv
