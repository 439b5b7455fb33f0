rtl/common/vt_pkg.sv
rtl/common/vt_crc32_pkg.sv
rtl/common/vt_crc32_256.sv
rtl/vt_rx_dec/vt_rx_dec_delin.sv
rtl/vt_rx_dec/vt_rx_dec_sig.sv
rtl/vt_rx_dec/vt_rx_dec.sv
dv/unit/rx_dec/tb_rx_dec_pkg.sv
dv/unit/rx_dec/tb_rx_dec.sv
