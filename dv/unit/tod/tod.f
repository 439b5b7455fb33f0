rtl/common/vt_pkg.sv
rtl/common/vt_sync.sv
rtl/vt_tod/vt_tod_col.sv
rtl/vt_tod/vt_tod.sv
dv/unit/tod/tb_tod.sv
