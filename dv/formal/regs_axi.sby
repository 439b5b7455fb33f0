[tasks]
prove

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang --top regs_axi_check vt_regs_axi.sv regs_axi_check.sv
prep -top regs_axi_check

[files]
../../rtl/vt_regs/vt_regs_axi.sv
regs_axi_check.sv
