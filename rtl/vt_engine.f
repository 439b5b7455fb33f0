rtl/common/vt_pkg.sv
rtl/vt_regs/vt_regs.sv
rtl/vt_tod/vt_tod.sv
rtl/vt_sched/vt_sched.sv
rtl/vt_fbld/vt_fbld.sv
rtl/vt_sig_ins/vt_sig_ins.sv
rtl/vt_tx_enc/vt_tx_enc.sv
rtl/vt_rx_dec/vt_rx_dec.sv
rtl/vt_seq_an/vt_seq_an.sv
rtl/vt_lat/vt_lat.sv
rtl/vt_pstat/vt_pstat.sv
rtl/vt_engine/vt_engine.sv
