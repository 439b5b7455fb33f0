rtl/common/vt_pkg.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
rtl/vt_an_common/vt_an_pkg.sv
rtl/vt_an_common/vt_an_window.sv
rtl/vt_an_common/vt_an_forward.sv
rtl/vt_an_common/vt_an_state.sv
rtl/vt_an_common/vt_an_snap.sv
rtl/vt_an_common/vt_an_head.sv
rtl/vt_an_common/vt_an_pipe.sv
rtl/vt_seq_an/vt_seq_an_pkg.sv
rtl/vt_seq_an/vt_seq_an_update.sv
rtl/vt_seq_an/vt_seq_an.sv
rtl/vt_lat/vt_lat_pkg.sv
rtl/vt_lat/vt_lat_diff.sv
rtl/vt_lat/vt_lat_update.sv
rtl/vt_lat/vt_lat.sv
dv/unit/analyzer/analyzer_model_pkg.sv
dv/unit/analyzer/tb_analyzer.sv
