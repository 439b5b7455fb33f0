rtl/common/vt_pkg.sv
rtl/common/vt_crc32_pkg.sv
rtl/common/vt_crc32_256.sv
dv/unit/crc32/tb_crc32.sv
