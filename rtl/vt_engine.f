rtl/common/vt_pkg.sv
rtl/common/vt_crc32_pkg.sv
rtl/common/vt_ram_macro.sv
rtl/common/vt_ram_1p.sv
rtl/common/vt_ram_1r1w.sv
rtl/common/vt_fifo.sv
rtl/common/vt_sync.sv
rtl/common/vt_crc32_256.sv
rtl/vt_regs/vt_regs_pkg.sv
rtl/vt_regs/vt_regs_tbl.sv
rtl/vt_regs/vt_regs_stream.sv
rtl/vt_regs/vt_regs_sched.sv
rtl/vt_regs/vt_regs_axi.sv
rtl/vt_regs/vt_regs_an.sv
rtl/vt_regs/vt_regs_win.sv
rtl/vt_regs/vt_regs_csr.sv
rtl/vt_regs/vt_regs.sv
rtl/vt_tod/vt_tod_col.sv
rtl/vt_tod/vt_tod.sv
rtl/vt_sched/vt_sched_pkg.sv
rtl/vt_sched/vt_sched_cmd.sv
rtl/vt_sched/vt_sched_sweep.sv
rtl/vt_sched/vt_sched_queue.sv
rtl/vt_sched/vt_sched_pick.sv
rtl/vt_sched/vt_sched_len.sv
rtl/vt_sched/vt_sched_gen.sv
rtl/vt_sched/vt_sched_regen.sv
rtl/vt_sched/vt_sched_tconv.sv
rtl/vt_sched/vt_sched_timed.sv
rtl/vt_sched/vt_sched_cfg_ram.sv
rtl/vt_sched/vt_sched_gen_state.sv
rtl/vt_sched/vt_sched_com_state.sv
rtl/vt_sched/vt_sched_release.sv
rtl/vt_sched/vt_sched_abs_pkg.sv
rtl/vt_sched/vt_sched_abs_div.sv
rtl/vt_sched/vt_sched_abs_search.sv
rtl/vt_sched/vt_sched_abs_count.sv
rtl/vt_sched/vt_sched_abs_pick.sv
rtl/vt_sched/vt_sched_abs_keys.sv
rtl/vt_sched/vt_sched_abs_com.sv
rtl/vt_sched/vt_sched_abs_bound.sv
rtl/vt_sched/vt_sched_abs.sv
rtl/vt_sched/vt_sched_exec.sv
rtl/vt_sched/vt_sched_stream_state.sv
rtl/vt_sched/vt_sched.sv
rtl/vt_fbld/vt_fbld_pkg.sv
rtl/vt_fbld/vt_fbld_cfg.sv
rtl/vt_fbld/vt_fbld_mod.sv
rtl/vt_fbld/vt_fbld_beat.sv
rtl/vt_fbld/vt_fbld_hdr.sv
rtl/vt_fbld/vt_fbld.sv
rtl/vt_sig_ins/vt_sig_ins.sv
rtl/vt_csum/vt_csum.sv
rtl/vt_tx_enc/vt_tx_enc_pkg.sv
rtl/vt_tx_enc/vt_tx_enc_desc.sv
rtl/vt_tx_enc/vt_tx_enc_fifo.sv
rtl/vt_tx_enc/vt_tx_enc_launch.sv
rtl/vt_tx_enc/vt_tx_enc_sum.sv
rtl/vt_tx_enc/vt_tx_enc.sv
rtl/vt_rx_dec/vt_rx_dec_delin.sv
rtl/vt_rx_dec/vt_rx_dec_sig.sv
rtl/vt_rx_dec/vt_rx_dec.sv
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
rtl/vt_cap/vt_cap_pkg.sv
rtl/vt_cap/vt_cap_front.sv
rtl/vt_cap/vt_cap_ring.sv
rtl/vt_cap/vt_cap_queue.sv
rtl/vt_cap/vt_cap_rec.sv
rtl/vt_cap/vt_cap_regs.sv
rtl/vt_cap/vt_cap.sv
rtl/vt_pstat/vt_pstat_counter.sv
rtl/vt_pstat/vt_pstat_hist.sv
rtl/vt_pstat/vt_pstat.sv
rtl/vt_engine/vt_engine.sv
