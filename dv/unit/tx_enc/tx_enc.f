rtl/common/vt_pkg.sv
rtl/common/vt_crc32_pkg.sv
rtl/common/vt_ram_macro.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
rtl/common/vt_fifo.sv
rtl/common/vt_crc32_256.sv
rtl/vt_tx_enc/vt_tx_enc_pkg.sv
rtl/vt_tx_enc/vt_tx_enc_desc.sv
rtl/vt_tx_enc/vt_tx_enc_fifo.sv
rtl/vt_tx_enc/vt_tx_enc_launch.sv
rtl/vt_tx_enc/vt_tx_enc_sum.sv
rtl/vt_tx_enc/vt_tx_enc.sv
dv/unit/tx_enc/tb_tx_enc.sv
