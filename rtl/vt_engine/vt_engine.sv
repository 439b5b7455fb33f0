// Port engine top: transmit and receive paths behind one AXI4-Lite port.
module vt_engine
  import vt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    // AXI4-LITE
    input  logic              i_axil_awvalid,
    output logic              o_axil_awready,
    input  logic [      19:0] i_axil_awaddr,
    input  logic [       2:0] i_axil_awprot,
    input  logic              i_axil_wvalid,
    output logic              o_axil_wready,
    input  logic [      31:0] i_axil_wdata,
    input  logic [       3:0] i_axil_wstrb,
    output logic              o_axil_bvalid,
    input  logic              i_axil_bready,
    output logic [       1:0] o_axil_bresp,
    input  logic              i_axil_arvalid,
    output logic              o_axil_arready,
    input  logic [      19:0] i_axil_araddr,
    input  logic [       2:0] i_axil_arprot,
    output logic              o_axil_rvalid,
    input  logic              i_axil_rready,
    output logic [      31:0] o_axil_rdata,
    output logic [       1:0] o_axil_rresp,
    // TIME
    input  logic              i_pps,
    // MII
    output logic [MII_DW-1:0] o_tx_mii_data,
    output logic [MII_CW-1:0] o_tx_mii_ctrl,
    input  logic [MII_DW-1:0] i_rx_mii_data,
    input  logic [MII_CW-1:0] i_rx_mii_ctrl
);

  // PATH RESETS
  logic tx_rst_n;
  logic rx_rst_n;

  // TIME OF DAY
  tod_ctrl_t tod_ctrl;
  tod_stat_t tod_stat;
  stime_t stime;
  ts_t tx_col_ts[COL_N];
  gate_time_t tx_gate_time;
  rx_ts_t rx_col_ts[COL_N];
  logic sec_tick;

  // SCHEDULER AND TABLES
  stream_cmd_t stream_cmd;
  logic stream_cmd_ready;
  logic commit;
  logic gen_bank;
  logic [TX_STREAMS-1:0] stream_running;
  tbl_req_t gen_tbl_req;
  tbl_rsp_t gen_tbl_rsp;
  tbl_req_t bld_tbl_req;
  tbl_rsp_t bld_tbl_rsp;
  logic desc_valid;
  logic desc_ready;
  tx_desc_t desc;
  logic bld_done_valid;
  logic bld_done_bank;
  win_req_t tpl_win_req;
  win_rsp_t tpl_win_rsp;

  // TRANSMIT BEATS
  logic bld_beat_valid;
  logic bld_beat_ready;
  beat_t bld_beat;
  frame_info_t bld_info;
  logic sig_beat_valid;
  logic sig_beat_ready;
  beat_t sig_beat;
  frame_info_t sig_info;
  logic sig_nofit;
  logic launch_desc_valid;
  launch_desc_t launch_desc;
  logic csum_skip;
  logic [7:0] port_ipg;
  tx_evt_t tx_evt;
  logic tod_jump_go;
  logic tod_jump;
  logic [GATE_NUM_W-1:0] gate_free;
  logic gate_launch;
  logic [TX_SID_W-1:0] abs_skip_sel;
  logic [31:0] abs_skip_count;

  // RECEIVE
  an_cfg_t an_cfg;
  an_edges_t lat_edges;
  logic rx_state_clear;
  logic rx_cnt_clear;
  logic stat_valid[STAT_LANES];
  rx_rec_t stat_rec[STAT_LANES];
  logic rec_valid;
  rx_rec_t rec;
  rx_word_t rx_word;
  seq_verdict_t seq_verdict;
  logic lat_range_err;
  win_req_t seq_win_req;
  win_rsp_t seq_win_rsp;
  win_req_t lat_win_req;
  win_rsp_t lat_win_rsp;

  // PORT STATISTICS
  logic snapshot;
  logic cnt_clear;
  win_req_t cnt_win_req;
  win_rsp_t cnt_win_rsp;

  // CAPTURE
  win_req_t cap_win_req;
  win_rsp_t cap_win_rsp;
  // SCHEDULER CONTROL
  mix_cfg_t mix;
  logic sched_release_valid;
  logic sched_release_bank;
  logic sched_cache_fill;

  // REGISTERS
  vt_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (o_axil_awready),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_awprot     (i_axil_awprot),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (o_axil_wready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .o_axil_bvalid     (o_axil_bvalid),
      .i_axil_bready     (i_axil_bready),
      .o_axil_bresp      (o_axil_bresp),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (o_axil_arready),
      .i_axil_araddr     (i_axil_araddr),
      .i_axil_arprot     (i_axil_arprot),
      .o_axil_rvalid     (o_axil_rvalid),
      .i_axil_rready     (i_axil_rready),
      .o_axil_rdata      (o_axil_rdata),
      .o_axil_rresp      (o_axil_rresp),
      .o_tx_rst_n        (tx_rst_n),
      .o_rx_rst_n        (rx_rst_n),
      .o_tod_ctrl        (tod_ctrl),
      .i_tod_stat        (tod_stat),
      .o_stream_cmd      (stream_cmd),
      .i_stream_cmd_ready(stream_cmd_ready),
      .o_commit          (commit),
      .o_gen_bank        (gen_bank),
      .i_sched_cache_fill(sched_cache_fill),
      .i_stream_running  (stream_running),
      .i_gen_tbl_req     (gen_tbl_req),
      .o_gen_tbl_rsp     (gen_tbl_rsp),
      .i_release_valid   (sched_release_valid),
      .i_release_bank    (sched_release_bank),
      .i_bld_tbl_req     (bld_tbl_req),
      .o_bld_tbl_rsp     (bld_tbl_rsp),
      .i_bld_done_valid  (bld_done_valid),
      .i_bld_done_bank   (bld_done_bank),
      .o_tpl_win_req     (tpl_win_req),
      .i_tpl_win_rsp     (tpl_win_rsp),
      .o_port_ipg        (port_ipg),
      .o_an_cfg          (an_cfg),
      .o_lat_edges       (lat_edges),
      .o_rx_state_clear  (rx_state_clear),
      .o_rx_cnt_clear    (rx_cnt_clear),
      .o_seq_win_req     (seq_win_req),
      .i_seq_win_rsp     (seq_win_rsp),
      .o_lat_win_req     (lat_win_req),
      .i_lat_win_rsp     (lat_win_rsp),
      .o_snapshot        (snapshot),
      .o_cnt_clear       (cnt_clear),
      .o_cnt_win_req     (cnt_win_req),
      .i_cnt_win_rsp     (cnt_win_rsp),
      .o_cap_win_req     (cap_win_req),
      .i_cap_win_rsp     (cap_win_rsp),
      .o_mix             (mix),
      .o_abs_skip_sel    (abs_skip_sel),
      .i_abs_skip_count  (abs_skip_count)
  );

  // TIME OF DAY
  vt_tod u_tod (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_pps      (i_pps),
      .i_ctrl     (tod_ctrl),
      .o_stat     (tod_stat),
      .o_stime    (stime),
      .o_tx_col_ts(tx_col_ts),
      .o_rx_col_ts(rx_col_ts),
      .o_sec_tick (sec_tick),
      .o_gate_time(tx_gate_time),
      .i_jump_go  (tod_jump_go),
      .o_jump     (tod_jump)
  );

  // TRANSMIT PATH
  vt_sched u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (tx_rst_n),
      .i_stime         (stime),
      .i_cmd           (stream_cmd),
      .o_cmd_ready     (stream_cmd_ready),
      .i_commit        (commit),
      .i_gen_bank      (gen_bank),
      .o_cache_fill    (sched_cache_fill),
      .o_tbl_req       (gen_tbl_req),
      .i_tbl_rsp       (gen_tbl_rsp),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .i_desc_ready    (desc_ready),
      .o_running       (stream_running),
      .i_mix           (mix),
      .o_release_valid (sched_release_valid),
      .o_release_bank  (sched_release_bank),
      .i_tod           (tod_stat.now),
      .i_inc_ns        (tod_ctrl.inc_ns),
      .i_inc_frac      (tod_ctrl.inc_frac),
      .i_slew_active   (tod_stat.slew_active),
      .i_slew_frac     (tod_ctrl.slew_frac),
      .i_jump_wait     (tod_stat.jump_wait),
      .o_jump_go       (tod_jump_go),
      .i_jump          (tod_jump),
      .i_gate_launch   (gate_launch),
      .o_gate_free     (gate_free),
      .i_abs_skip_sel  (abs_skip_sel),
      .o_abs_skip_count(abs_skip_count)
  );

  vt_fbld u_fbld (
      .i_clk           (i_clk),
      .i_rst_n         (tx_rst_n),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc),
      .o_desc_ready    (desc_ready),
      .o_tbl_req       (bld_tbl_req),
      .i_tbl_rsp       (bld_tbl_rsp),
      .o_cfg_done_valid(bld_done_valid),
      .o_cfg_done_bank (bld_done_bank),
      .i_tpl_win_req   (tpl_win_req),
      .o_tpl_win_rsp   (tpl_win_rsp),
      .o_beat_valid    (bld_beat_valid),
      .o_beat          (bld_beat),
      .o_info          (bld_info),
      .i_beat_ready    (bld_beat_ready)
  );

  vt_sig_ins u_sig_ins (
      .i_clk       (i_clk),
      .i_rst_n     (tx_rst_n),
      .i_beat_valid(bld_beat_valid),
      .i_beat      (bld_beat),
      .i_info      (bld_info),
      .o_beat_ready(bld_beat_ready),
      .o_beat_valid(sig_beat_valid),
      .o_beat      (sig_beat),
      .o_info      (sig_info),
      .i_beat_ready(sig_beat_ready),
      .o_nofit     (sig_nofit)
  );

  vt_csum u_csum (
      .i_clk       (i_clk),
      .i_rst_n     (tx_rst_n),
      .i_beat_valid(sig_beat_valid),
      .i_beat_ready(sig_beat_ready),
      .i_beat      (sig_beat),
      .i_info      (sig_info),
      .o_desc_valid(launch_desc_valid),
      .o_desc      (launch_desc)
  );

  vt_tx_enc u_tx_enc (
      .i_clk        (i_clk),
      .i_rst_n      (tx_rst_n),
      .i_beat_valid (sig_beat_valid),
      .i_beat       (sig_beat),
      .i_info       (sig_info),
      .o_beat_ready (sig_beat_ready),
      .i_desc_valid (launch_desc_valid),
      .i_desc       (launch_desc),
      .i_stime      (stime),
      .i_col_ts     (tx_col_ts),
      .i_gate_time  (tx_gate_time),
      .i_gate_free  (gate_free),
      .i_ipg        (port_ipg),
      .o_mii_data   (o_tx_mii_data),
      .o_mii_ctrl   (o_tx_mii_ctrl),
      .o_evt        (tx_evt),
      .o_gate_launch(gate_launch),
      .o_csum_skip  (csum_skip)
  );

  // RECEIVE PATH
  vt_rx_dec u_rx_dec (
      .i_clk       (i_clk),
      .i_rst_n     (rx_rst_n),
      .i_mii_data  (i_rx_mii_data),
      .i_mii_ctrl  (i_rx_mii_ctrl),
      .i_col_ts    (rx_col_ts),
      .i_cfg       (an_cfg),
      .o_stat_valid(stat_valid),
      .o_stat_rec  (stat_rec),
      .o_rec_valid (rec_valid),
      .o_rec       (rec),
      .o_word      (rx_word)
  );

  vt_seq_an u_seq_an (
      .i_clk        (i_clk),
      .i_rst_n      (rx_rst_n),
      .i_rec_valid  (rec_valid),
      .i_rec        (rec),
      .i_cfg        (an_cfg),
      .i_state_clear(rx_state_clear),
      .i_cnt_clear  (rx_cnt_clear),
      .i_snapshot   (snapshot),
      .i_win_req    (seq_win_req),
      .o_win_rsp    (seq_win_rsp),
      .o_verdict    (seq_verdict)
  );

  vt_lat u_lat (
      .i_clk        (i_clk),
      .i_rst_n      (rx_rst_n),
      .i_rec_valid  (rec_valid),
      .i_rec        (rec),
      .i_edges      (lat_edges),
      .i_state_clear(rx_state_clear),
      .i_cnt_clear  (rx_cnt_clear),
      .i_snapshot   (snapshot),
      .i_win_req    (lat_win_req),
      .o_win_rsp    (lat_win_rsp),
      .o_range_err  (lat_range_err)
  );

  vt_cap u_cap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_path_rst_n(rx_rst_n),
      .i_word      (rx_word),
      .i_rec_valid (stat_valid),
      .i_rec       (stat_rec),
      .i_verdict   (seq_verdict),
      .i_range_err (lat_range_err),
      .i_win_req   (cap_win_req),
      .o_win_rsp   (cap_win_rsp)
  );

  vt_pstat u_pstat (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tx_evt      (tx_evt),
      .i_tx_nofit    (sig_nofit),
      .i_tx_csum_skip(csum_skip),
      .i_stat_valid  (stat_valid),
      .i_stat_rec    (stat_rec),
      .i_sec_tick    (sec_tick),
      .i_snapshot    (snapshot),
      .i_clear       (cnt_clear),
      .i_win_req     (cnt_win_req),
      .o_win_rsp     (cnt_win_rsp)
  );

endmodule
