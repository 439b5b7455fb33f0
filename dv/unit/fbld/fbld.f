rtl/common/vt_pkg.sv
rtl/common/vt_crc32_pkg.sv
rtl/common/vt_ram_macro.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
rtl/common/vt_fifo.sv
rtl/vt_fbld/vt_fbld_pkg.sv
rtl/vt_fbld/vt_fbld_cfg.sv
rtl/vt_fbld/vt_fbld_mod.sv
rtl/vt_fbld/vt_fbld_beat.sv
rtl/vt_fbld/vt_fbld_hdr.sv
rtl/vt_fbld/vt_fbld.sv
rtl/vt_sig_ins/vt_sig_ins.sv
dv/unit/fbld/tb_fbld.sv
