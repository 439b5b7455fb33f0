rtl/common/vt_pkg.sv
rtl/common/vt_ram_macro.sv
rtl/common/vt_ram_1p.sv
rtl/vt_regs/vt_regs_pkg.sv
rtl/vt_regs/vt_regs_tbl.sv
rtl/vt_regs/vt_regs_stream.sv
rtl/vt_regs/vt_regs_sched.sv
rtl/vt_regs/vt_regs_axi.sv
rtl/vt_regs/vt_regs_an.sv
rtl/vt_regs/vt_regs_win.sv
rtl/vt_regs/vt_regs_csr.sv
rtl/vt_regs/vt_regs.sv
dv/unit/regs/tb_regs.sv
