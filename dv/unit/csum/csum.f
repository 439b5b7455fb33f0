rtl/common/vt_pkg.sv
rtl/vt_csum/vt_csum.sv
dv/unit/csum/tb_csum.sv
