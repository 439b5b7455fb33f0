[options]
mode prove

[engines]
abc pdr

[script]
read_slang --keep-hierarchy -D SYNTHESIS --top vt_regs vt_pkg.sv vt_ram_macro.sv vt_ram_1p.sv vt_regs_pkg.sv vt_regs_tbl.sv vt_regs_stream.sv vt_regs_sched.sv vt_regs_axi.sv vt_regs_axi_mutant.sv vt_regs_an.sv vt_regs_win.sv vt_regs_csr.sv vt_regs.sv
# Units behind the front end answer freely
hierarchy -top vt_regs
cutpoint vt_regs/u_an vt_regs/u_stream vt_regs/u_sched_regs
hierarchy -top vt_regs
prep -top vt_regs
# Both front ends power up alike
zinit -all vt_regs_axi*
flatten
setundef -undriven -anyseq

[files]
src/vt_pkg.sv
src/vt_ram_macro.sv
src/vt_ram_1p.sv
src/vt_regs_pkg.sv
src/vt_regs_tbl.sv
src/vt_regs_stream.sv
src/vt_regs_sched.sv
src/vt_regs_axi.sv
src/vt_regs_axi_mutant.sv
src/vt_regs_an.sv
src/vt_regs_win.sv
src/vt_regs_csr.sv
src/vt_regs.sv
