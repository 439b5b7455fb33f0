// Receive MII decoder: delineation, stamps, FCS, signature and frame records.
module vt_rx_dec
  import vt_pkg::*;
  import vt_crc32_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic     [MII_DW-1:0] i_mii_data,
    input  logic     [MII_CW-1:0] i_mii_ctrl,
    input  rx_ts_t                i_col_ts    [     COL_N],
    // verilator lint_off UNUSEDSIGNAL
    // The first sequence belongs to the sequence analyzer.
    input  an_cfg_t               i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  o_stat_valid[STAT_LANES],
    output rx_rec_t               o_stat_rec  [STAT_LANES],
    output logic                  o_rec_valid,
    output rx_rec_t               o_rec,
    output rx_word_t              o_word
);

  localparam int POS_W = 6;
  localparam int GAP_W = 16;
  localparam int ENG_N = 2;
  localparam int LANE_N = STAT_LANES;  // size of the port record lanes
  localparam int SIG_LAT = 4;  // end stage to signature result
  // Results are joined DELAY cycles after the end stage. A frame whose FCS
  // engine got its end one word early has its result one cycle older.
  localparam int DELAY = ((CRC_LAT > SIG_LAT) ? CRC_LAT : SIG_LAT) + 1;
  localparam int FCS_TAP = DELAY - CRC_LAT;
  localparam int SIG_TAP = DELAY - SIG_LAT;
  localparam logic [LEN_W-1:0] RUNT_LEN = LEN_W'(FRAME_MIN);

  // PORT REGISTERS
  logic              port_valid_r;
  logic [MII_DW-1:0] port_data_r;
  logic [MII_CW-1:0] port_ctrl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
    end else begin
      port_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    port_data_r <= i_mii_data;
    port_ctrl_r <= i_mii_ctrl;
  end

  // DELINEATION
  logic                end_word_valid;
  logic   [MII_DW-1:0] end_word_data;
  logic                end_valid      [LANE_N];
  logic                end_code       [LANE_N];
  logic   [ POS_W-1:0] end_pos        [LANE_N];
  logic   [ POS_W-1:0] end_data_start [LANE_N];
  logic   [ LEN_W-1:0] end_len_base   [LANE_N];
  logic   [ GAP_W-1:0] end_gap        [LANE_N];
  rx_ts_t              end_ts         [LANE_N];
  logic                end_engine     [LANE_N];
  logic                end_eof_prev   [LANE_N];
  logic                end_dropped;
  logic                open;
  logic   [ LEN_W-1:0] open_len;
  logic                eng_valid      [ ENG_N];
  logic                eng_sof        [ ENG_N];
  logic                eng_eof        [ ENG_N];
  logic   [       4:0] eng_first      [ ENG_N];
  logic   [       4:0] eng_last       [ ENG_N];

  vt_rx_dec_delin #(
      .LANE_N(LANE_N)
  ) u_delin (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (port_valid_r),
      .i_data          (port_data_r),
      .i_ctrl          (port_ctrl_r),
      .i_col_ts        (i_col_ts),
      .o_valid         (end_word_valid),
      .o_data          (end_word_data),
      .o_end_valid     (end_valid),
      .o_end_code      (end_code),
      .o_end_pos       (end_pos),
      .o_end_data_start(end_data_start),
      .o_end_len_base  (end_len_base),
      .o_end_gap       (end_gap),
      .o_end_ts        (end_ts),
      .o_end_engine    (end_engine),
      .o_end_eof_prev  (end_eof_prev),
      .o_end_dropped   (end_dropped),
      .o_open          (open),
      .o_open_len      (open_len),
      .o_eng_valid     (eng_valid),
      .o_eng_sof       (eng_sof),
      .o_eng_eof       (eng_eof),
      .o_eng_first     (eng_first),
      .o_eng_last      (eng_last)
  );

  // WORD FOR CAPTURE
  always_comb begin
    o_word.valid    = end_word_valid;
    o_word.data     = end_word_data;
    o_word.end_base = end_len_base[0];
    for (int lane = 0; lane < LANE_N; lane++) begin
      o_word.end_valid[lane] = end_valid[lane];
      o_word.end_start[lane] = end_data_start[lane];
      o_word.end_pos[lane]   = end_pos[lane];
    end
    o_word.open     = open;
    o_word.open_len = open_len;
  end

  // FCS ENGINES
  logic fcs_valid[ENG_N];
  logic fcs_ok   [ENG_N];

  for (genvar engine = 0; engine < ENG_N; engine++) begin : g_fcs
    logic [31:0] crc_unused;

    vt_crc32_256 u_crc (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (eng_valid[engine]),
        .i_sof       (eng_sof[engine]),
        .i_eof       (eng_eof[engine]),
        .i_first     (eng_first[engine]),
        .i_last      (eng_last[engine]),
        .i_data      (end_word_data),
        .o_valid     (fcs_valid[engine]),
        .o_crc       (crc_unused),
        .o_residue_ok(fcs_ok[engine])
    );
  end

  // SIGNATURE
  logic                 sig_valid;
  logic                 sig_ok;
  logic [SIG_SID_W-1:0] sig_stream;
  logic [    SEQ_W-1:0] sig_seq;
  ts_t                  sig_tx_ts;

  vt_rx_dec_sig u_sig (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (end_word_valid),
      .i_data   (end_word_data),
      .i_end_pos(end_pos[0]),
      .i_offset (i_cfg.sig_offset),
      .o_valid  (sig_valid),
      .o_ok     (sig_ok),
      .o_stream (sig_stream),
      .o_seq    (sig_seq),
      .o_tx_ts  (sig_tx_ts)
  );

  // RECORD FIELDS
  typedef struct packed {
    logic             code;
    logic [LEN_W-1:0] len;
    logic [GAP_W-1:0] gap;
    rx_ts_t           ts;
    logic             runt;
    logic             oversize;
    logic             short_fcs;  // fewer than four bytes
    logic             sig_fit;
    logic             engine;
    logic             eof_prev;
  } lane_info_t;

  lane_info_t info[LANE_N];

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      info[lane].code = end_code[lane];
      info[lane].len = end_len_base[lane] + LEN_W'(end_pos[lane]) - LEN_W'(end_data_start[lane]);
      info[lane].gap = end_gap[lane];
      info[lane].ts = end_ts[lane];
      info[lane].runt = info[lane].len < RUNT_LEN;
      info[lane].oversize = info[lane].len > i_cfg.max_len;
      info[lane].short_fcs = info[lane].len < LEN_W'(FCS_BYTES);
      info[lane].sig_fit = info[lane].len >= LEN_W'(SIG_BYTES + FCS_BYTES) + LEN_W'(i_cfg.sig_offset);
      info[lane].engine = end_engine[lane];
      info[lane].eof_prev = end_eof_prev[lane];
    end
  end

  // RESULT WAIT
  logic       wait_valid_r[DELAY][LANE_N];
  lane_info_t wait_info_r [DELAY][LANE_N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '{default: 1'b0};
    end else begin
      wait_valid_r[0] <= end_valid;
      for (int stage = 1; stage < DELAY; stage++) begin
        wait_valid_r[stage] <= wait_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wait_info_r[0] <= info;
    for (int stage = 1; stage < DELAY; stage++) begin
      wait_info_r[stage] <= wait_info_r[stage-1];
    end
  end

  logic [FCS_TAP:0] fcs_ok_r   [ENG_N];
  logic [FCS_TAP:0] fcs_valid_r[ENG_N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fcs_valid_r <= '{default: '0};
    end else begin
      for (int engine = 0; engine < ENG_N; engine++) begin
        fcs_valid_r[engine] <= {fcs_valid_r[engine][FCS_TAP-1:0], fcs_valid[engine]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < ENG_N; engine++) begin
      fcs_ok_r[engine] <= {fcs_ok_r[engine][FCS_TAP-1:0], fcs_ok[engine]};
    end
  end

  logic                 sig_ok_r    [SIG_TAP];
  logic [SIG_SID_W-1:0] sig_stream_r[SIG_TAP];
  logic [    SEQ_W-1:0] sig_seq_r   [SIG_TAP];
  ts_t                  sig_tx_ts_r [SIG_TAP];

  always_ff @(posedge i_clk) begin
    sig_ok_r[0]     <= sig_ok;
    sig_stream_r[0] <= sig_stream;
    sig_seq_r[0]    <= sig_seq;
    sig_tx_ts_r[0]  <= sig_tx_ts;
    for (int stage = 1; stage < SIG_TAP; stage++) begin
      sig_ok_r[stage]     <= sig_ok_r[stage-1];
      sig_stream_r[stage] <= sig_stream_r[stage-1];
      sig_seq_r[stage]    <= sig_seq_r[stage-1];
      sig_tx_ts_r[stage]  <= sig_tx_ts_r[stage-1];
    end
  end

  // JOIN
  lane_info_t done_info    [LANE_N];
  logic       done_valid   [LANE_N];
  logic       done_fcs_bad [LANE_N];
  logic       done_fcs_seen[LANE_N];
  rx_rec_t    done_rec     [LANE_N];

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      done_info[lane]  = wait_info_r[DELAY-1][lane];
      done_valid[lane] = wait_valid_r[DELAY-1][lane];
      if (done_info[lane].eof_prev) begin
        done_fcs_seen[lane] = fcs_valid_r[done_info[lane].engine][FCS_TAP];
        done_fcs_bad[lane]  = !fcs_ok_r[done_info[lane].engine][FCS_TAP];
      end else begin
        done_fcs_seen[lane] = fcs_valid_r[done_info[lane].engine][FCS_TAP-1];
        done_fcs_bad[lane]  = !fcs_ok_r[done_info[lane].engine][FCS_TAP-1];
      end
      done_rec[lane] = '0;
      done_rec[lane].len = done_info[lane].len;
      done_rec[lane].gap = done_info[lane].gap;
      done_rec[lane].rx_ts = done_info[lane].ts;
      done_rec[lane].code_err = done_info[lane].code;
      done_rec[lane].runt = done_info[lane].runt;
      done_rec[lane].oversize = done_info[lane].oversize;
      done_rec[lane].fcs_err  = !done_info[lane].code &&
          (done_info[lane].short_fcs || done_fcs_bad[lane]);
    end

    // Only lane 0 can carry a frame long enough for a signature.
    if (!done_rec[0].code_err && !done_rec[0].fcs_err && !done_rec[0].runt &&
        done_info[0].sig_fit && sig_ok_r[SIG_TAP-1]) begin
      done_rec[0].sig_ok = 1'b1;
      done_rec[0].stream = sig_stream_r[SIG_TAP-1];
      done_rec[0].seq    = sig_seq_r[SIG_TAP-1];
      done_rec[0].tx_ts  = sig_tx_ts_r[SIG_TAP-1];
    end
  end

  // OUTPUTS
  logic    stat_valid_r[LANE_N];
  rx_rec_t stat_rec_r  [LANE_N];
  logic    rec_valid_r;
  rx_rec_t rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= '{default: 1'b0};
      rec_valid_r  <= 1'b0;
    end else begin
      stat_valid_r <= done_valid;
      rec_valid_r  <= done_valid[0] && !done_info[0].runt;
    end
  end

  always_ff @(posedge i_clk) begin
    stat_rec_r <= done_rec;
    rec_r      <= done_rec[0];
  end

  assign o_stat_valid = stat_valid_r;
  assign o_stat_rec   = stat_rec_r;
  assign o_rec_valid  = rec_valid_r;
  assign o_rec        = rec_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar lane = 1; lane < LANE_N; lane++) begin : g_later_lane
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_stat_valid[lane] |-> o_stat_valid[lane-1] && o_stat_rec[lane].runt)
    else $error("vt_rx_dec: later record of a word without the earlier one, or not a runt");
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> o_stat_valid[0] && !o_rec.runt && o_rec == o_stat_rec[0])
  else $error("vt_rx_dec: analyzer record differs from its port record");
  for (genvar lane = 0; lane < LANE_N; lane++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_stat_valid[lane] |-> o_stat_rec[lane].runt == (o_stat_rec[lane].len < RUNT_LEN))
    else $error("vt_rx_dec: runt flag disagrees with the length");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_stat_valid[lane] && o_stat_rec[lane].code_err |-> !o_stat_rec[lane].fcs_err && !o_stat_rec[lane].sig_ok)
    else $error("vt_rx_dec: code error with FCS or signature result");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_stat_valid[lane] && o_stat_rec[lane].sig_ok |-> !o_stat_rec[lane].fcs_err && !o_stat_rec[lane].runt)
    else $error("vt_rx_dec: good signature on a bad frame");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        done_valid[lane] && !done_info[lane].code && !done_info[lane].short_fcs |-> done_fcs_seen[lane])
    else $error("vt_rx_dec: FCS result missing for a terminated frame");
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_word_valid |-> ##SIG_LAT sig_valid)
  else $error("vt_rx_dec: signature result latency");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !end_dropped)
  else $error("vt_rx_dec: more frame ends in one word than record lanes");
`endif

endmodule
