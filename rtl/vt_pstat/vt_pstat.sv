// Port statistics: 64-bit counters, histograms, snapshot and last-second rates.
module vt_pstat
  import vt_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  tx_evt_t  i_tx_evt,
    input  logic     i_tx_nofit,
    input  logic     i_tx_csum_skip,
    input  logic     i_stat_valid  [STAT_LANES],
    input  rx_rec_t  i_stat_rec    [STAT_LANES],
    input  logic     i_sec_tick,
    input  logic     i_snapshot,
    input  logic     i_clear,
    // The window is read-only, so write data is never used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  win_req_t i_win_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output win_rsp_t o_win_rsp
);

  // COUNTER INDEX
  typedef enum logic [3:0] {
    CNT_TX_FRAMES          = 4'd0,
    CNT_TX_BYTES           = 4'd1,
    CNT_TX_FCS_ERR         = 4'd2,
    CNT_TX_SIG_NOFIT       = 4'd3,
    CNT_RX_FRAMES          = 4'd4,
    CNT_RX_BYTES           = 4'd5,
    CNT_RX_FCS_ERR         = 4'd6,
    CNT_RX_RUNT            = 4'd7,
    CNT_RX_OVERSIZE        = 4'd8,
    CNT_RX_CODE_ERR        = 4'd9,
    CNT_RX_SIG_ERR         = 4'd10,
    CNT_RX_UNTRACKED       = 4'd11,
    CNT_TX_FRAMES_LAST_SEC = 4'd12,
    CNT_TX_BYTES_LAST_SEC  = 4'd13,
    CNT_RX_FRAMES_LAST_SEC = 4'd14,
    CNT_RX_BYTES_LAST_SEC  = 4'd15
  } cnt_index_e;

  localparam int LIVE_N = 12;
  localparam int RATE_N = 4;
  localparam int CNT_N = LIVE_N + RATE_N;
  localparam int INC_W = LEN_W + 3;  // every receive lane's length in one cycle
  localparam int WIN_BYTES = 1024;  // 128 counter slots, histograms included
  localparam int WIN_INDEX_W = 7;
  localparam int SIZE_BINS = 9;
  localparam int GAP_BINS = 9;
  localparam int HIST_N = 2 * SIZE_BINS + GAP_BINS;
  localparam int TX_SIZE_INDEX = 16;
  localparam int RX_SIZE_INDEX = 32;
  localparam int GAP_INDEX = 48;
  localparam int CSUM_SKIP_INDEX = 64;

  // Counters with a per-second rate, in the order of the LAST_SEC entries.
  localparam cnt_index_e RATE_SOURCE[RATE_N] = '{
      CNT_TX_FRAMES,
      CNT_TX_BYTES,
      CNT_RX_FRAMES,
      CNT_RX_BYTES
  };

  // INCREMENTS
  // Events, snapshot, clear and tick are registered together, so the counters
  // see them in one cycle.
  logic [INC_W-1:0] inc_nxt     [LIVE_N];
  logic [INC_W-1:0] inc_r       [LIVE_N];
  logic             snapshot_r;
  logic             clear_r;
  logic             tick_r;
  logic             csum_skip_r;

  function automatic logic [INC_W-1:0] count_lanes(input logic [STAT_LANES-1:0] flags);
    logic [INC_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < STAT_LANES; lane++) count += INC_W'(flags[lane]);
    return count;
  endfunction

  always_comb begin
    logic [STAT_LANES-1:0] rx_valid;
    logic [STAT_LANES-1:0] fcs_err;
    logic [STAT_LANES-1:0] runt;
    logic [STAT_LANES-1:0] oversize;
    logic [STAT_LANES-1:0] code_err;
    logic [STAT_LANES-1:0] sig_err;
    logic [STAT_LANES-1:0] untracked;
    logic [INC_W-1:0] rx_bytes;

    rx_bytes = '0;
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      rx_valid[lane] = i_stat_valid[lane];
      fcs_err[lane] = i_stat_valid[lane] && i_stat_rec[lane].fcs_err;
      runt[lane] = i_stat_valid[lane] && i_stat_rec[lane].runt;
      oversize[lane] = i_stat_valid[lane] && i_stat_rec[lane].oversize;
      code_err[lane] = i_stat_valid[lane] && i_stat_rec[lane].code_err;
      sig_err[lane] = i_stat_valid[lane] && !i_stat_rec[lane].runt &&
          !i_stat_rec[lane].code_err && !i_stat_rec[lane].fcs_err && !i_stat_rec[lane].sig_ok;
      untracked[lane] = i_stat_valid[lane] && i_stat_rec[lane].sig_ok &&
          (i_stat_rec[lane].stream >= SIG_SID_W'(RX_STREAMS));
      rx_bytes += i_stat_valid[lane] ? INC_W'(i_stat_rec[lane].len) : '0;
    end

    inc_nxt[CNT_TX_FRAMES]    = INC_W'(i_tx_evt.valid);
    inc_nxt[CNT_TX_BYTES]     = i_tx_evt.valid ? INC_W'(i_tx_evt.len) : '0;
    inc_nxt[CNT_TX_FCS_ERR]   = INC_W'(i_tx_evt.valid && i_tx_evt.fcs_err);
    inc_nxt[CNT_TX_SIG_NOFIT] = INC_W'(i_tx_nofit);
    inc_nxt[CNT_RX_FRAMES]    = count_lanes(rx_valid);
    inc_nxt[CNT_RX_BYTES]     = rx_bytes;
    inc_nxt[CNT_RX_FCS_ERR]   = count_lanes(fcs_err);
    inc_nxt[CNT_RX_RUNT]      = count_lanes(runt);
    inc_nxt[CNT_RX_OVERSIZE]  = count_lanes(oversize);
    inc_nxt[CNT_RX_CODE_ERR]  = count_lanes(code_err);
    inc_nxt[CNT_RX_SIG_ERR]   = count_lanes(sig_err);
    inc_nxt[CNT_RX_UNTRACKED] = count_lanes(untracked);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < LIVE_N; index++) inc_r[index] <= '0;
      snapshot_r  <= 1'b0;
      clear_r     <= 1'b0;
      tick_r      <= 1'b0;
      csum_skip_r <= 1'b0;
    end else begin
      inc_r       <= inc_nxt;
      snapshot_r  <= i_snapshot;
      clear_r     <= i_clear;
      tick_r      <= i_sec_tick;
      csum_skip_r <= i_tx_csum_skip;
    end
  end

  // LIVE COUNTERS
  logic [63:0] live_value[LIVE_N];

  for (genvar index = 0; index < LIVE_N; index++) begin : g_live
    vt_pstat_counter #(
        .INC_W(INC_W)
    ) u_counter (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_inc    (inc_r[index]),
        .i_restart(clear_r),
        .o_value  (live_value[index])
    );
  end

  // CHECKSUM SKIP COUNTER
  // It lies beyond the histograms, so it has its own snapshot copy.
  logic [63:0] csum_skip_value;
  logic [63:0] csum_skip_snap_r;

  vt_pstat_counter #(
      .INC_W(1)
  ) u_csum_skip (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_inc    (csum_skip_r),
      .i_restart(clear_r),
      .o_value  (csum_skip_value)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csum_skip_snap_r <= '0;
    end else if (snapshot_r) begin
      csum_skip_snap_r <= csum_skip_value;
    end
  end

  // LAST SECOND
  // A tick closes the current second: its count moves to the LAST_SEC value
  // and the events of the tick cycle open the next second. A clear in the
  // same cycle wins and zeroes both.
  logic [63:0] second_value[RATE_N];
  logic [63:0] last_sec_r  [RATE_N];

  for (genvar rate = 0; rate < RATE_N; rate++) begin : g_rate
    vt_pstat_counter #(
        .INC_W(INC_W)
    ) u_counter (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_inc    (inc_r[RATE_SOURCE[rate]]),
        .i_restart(clear_r || tick_r),
        .o_value  (second_value[rate])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_sec_r[rate] <= '0;
      end else if (clear_r) begin
        last_sec_r[rate] <= '0;
      end else if (tick_r) begin
        last_sec_r[rate] <= second_value[rate];
      end
    end
  end

  // SNAPSHOT
  // Every counter is copied as of the same cycle, before a clear or a tick of
  // that cycle.
  logic [63:0] snap_r[CNT_N];

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < CNT_N; index++) begin
      if (!i_rst_n) begin
        snap_r[index] <= '0;
      end else if (snapshot_r) begin
        snap_r[index] <= (index < LIVE_N) ? live_value[index] : last_sec_r[index-LIVE_N];
      end
    end
  end

  // HISTOGRAMS
  logic [63:0] hist_snap[HIST_N];

  vt_pstat_hist u_hist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tx_evt    (i_tx_evt),
      .i_stat_valid(i_stat_valid),
      .i_stat_rec  (i_stat_rec),
      .i_snapshot  (snapshot_r),
      .i_clear     (clear_r),
      .o_snap      (hist_snap)
  );

  // WINDOW
  // Counter i reads at byte 8i (bits 31:0) and 8i+4 (bits 63:32). Writes and
  // unassigned slots answer with an error. The read waits one cycle after the
  // request, so a request in the cycle after a SNAPSHOT still reads the new
  // copy.
  logic                   busy_r;
  logic                   ack_r;
  logic                   err_r;
  logic [           31:0] rdata_r;
  logic                   win_start;
  logic                   win_hit;
  logic                   win_slot;
  logic [WIN_INDEX_W-1:0] win_index;
  logic [           63:0] win_value;

  assign win_start = i_win_req.valid && !busy_r && !ack_r;
  assign win_index = i_win_req.addr[3+:WIN_INDEX_W];
  assign win_hit = !i_win_req.we && win_slot && (i_win_req.addr < WIN_AW'(WIN_BYTES)) &&
      (i_win_req.addr[1:0] == 2'b00);

  always_comb begin
    win_slot  = 1'b0;
    win_value = '0;
    if (win_index < WIN_INDEX_W'(CNT_N)) begin
      win_slot  = 1'b1;
      win_value = snap_r[win_index[$clog2(CNT_N)-1:0]];
    end
    for (int bin = 0; bin < SIZE_BINS; bin++) begin
      if (win_index == WIN_INDEX_W'(TX_SIZE_INDEX + bin)) begin
        win_slot  = 1'b1;
        win_value = hist_snap[bin];
      end
      if (win_index == WIN_INDEX_W'(RX_SIZE_INDEX + bin)) begin
        win_slot  = 1'b1;
        win_value = hist_snap[SIZE_BINS+bin];
      end
    end
    for (int bin = 0; bin < GAP_BINS; bin++) begin
      if (win_index == WIN_INDEX_W'(GAP_INDEX + bin)) begin
        win_slot  = 1'b1;
        win_value = hist_snap[2*SIZE_BINS+bin];
      end
    end
    if (win_index == WIN_INDEX_W'(CSUM_SKIP_INDEX)) begin
      win_slot  = 1'b1;
      win_value = csum_skip_snap_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      ack_r   <= 1'b0;
      err_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      busy_r <= win_start;
      ack_r  <= busy_r;
      if (busy_r) begin
        err_r   <= !win_hit;
        rdata_r <= !win_hit ? '0 : i_win_req.addr[2] ? win_value[63:32] : win_value[31:0];
      end
    end
  end

  assign o_win_rsp.ack   = ack_r;
  assign o_win_rsp.err   = err_r;
  assign o_win_rsp.rdata = rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |-> $past(i_win_req.valid))
  else $error("vt_pstat: acknowledge without a request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |=> !ack_r)
  else $error("vt_pstat: acknowledge longer than one cycle");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_start |=> ##1 ack_r)
  else $error("vt_pstat: request not answered in two cycles");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> i_win_req.valid)
  else $error("vt_pstat: request dropped before its acknowledge");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_tx_evt.valid,
        i_tx_nofit,
        i_tx_csum_skip,
        i_stat_valid[0],
        i_stat_valid[1],
        i_stat_valid[2],
        i_stat_valid[3],
        i_stat_valid[4],
        i_snapshot,
        i_clear,
        i_sec_tick
      }
  ))
  else $error("vt_pstat: unknown event strobe");
`endif

endmodule
