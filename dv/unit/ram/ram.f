rtl/common/vt_ram_macro.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
dv/unit/ram/tb_ram.sv
