[tasks]
streams2

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
streams2: read_slang -D VT_TX_STREAMS=2 --top sched_queue_check vt_pkg.sv vt_sched_pkg.sv vt_sched_queue.sv sched_queue_check.sv
prep -top sched_queue_check

[files]
../../rtl/common/vt_pkg.sv
../../rtl/vt_sched/vt_sched_pkg.sv
../../rtl/vt_sched/vt_sched_queue.sv
sched_queue_check.sv
