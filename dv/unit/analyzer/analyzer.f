rtl/common/vt_pkg.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
rtl/vt_seq_an/vt_seq_an.sv
rtl/vt_lat/vt_lat.sv
dv/unit/analyzer/analyzer_model_pkg.sv
dv/unit/analyzer/tb_analyzer.sv
