rtl/common/vt_pkg.sv
rtl/common/vt_crc32_pkg.sv
rtl/common/vt_crc32_256.sv
rtl/common/vt_ram_macro.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
rtl/common/vt_fifo.sv
rtl/vt_rx_dec/vt_rx_dec_delin.sv
rtl/vt_rx_dec/vt_rx_dec_sig.sv
rtl/vt_rx_dec/vt_rx_dec.sv
rtl/vt_cap/vt_cap_pkg.sv
rtl/vt_cap/vt_cap_front.sv
rtl/vt_cap/vt_cap_ring.sv
rtl/vt_cap/vt_cap_queue.sv
rtl/vt_cap/vt_cap_rec.sv
rtl/vt_cap/vt_cap_regs.sv
rtl/vt_cap/vt_cap.sv
dv/unit/cap/tb_cap.sv
