[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top fifo_check -G DEPTH=3 vt_fifo.sv fifo_check.sv
prep -top fifo_check

[files]
../../rtl/common/vt_fifo.sv
fifo_check.sv
