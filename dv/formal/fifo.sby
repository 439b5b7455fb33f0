[tasks]
depth3
depth4

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
depth3: read_slang --top fifo_check -G DEPTH=3 vt_fifo.sv fifo_check.sv
depth4: read_slang --top fifo_check -G DEPTH=4 vt_fifo.sv fifo_check.sv
prep -top fifo_check

[files]
../../rtl/common/vt_fifo.sv
fifo_check.sv
