+define+VT_ASAP7_MACROS
dv/unit/ram_macros/asap7_ram_models.sv
rtl/common/vt_ram_macro.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
dv/unit/ram/tb_ram.sv
dv/unit/ram_macros/tb_ram_macros.sv
