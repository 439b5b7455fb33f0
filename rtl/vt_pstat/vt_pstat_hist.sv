// Port frame-size histograms for both directions and the receive gap histogram.
module vt_pstat_hist
  import vt_pkg::*;
#(
    localparam int SIZE_BINS = 9,
    localparam int GAP_BINS  = 9,
    localparam int HIST_N    = 2 * SIZE_BINS + GAP_BINS
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  tx_evt_t        i_tx_evt,                  // the error flag belongs to the counters
    input  logic           i_stat_valid[STAT_LANES],
    input  rx_rec_t        i_stat_rec  [STAT_LANES],  // only lengths, gaps and size flags are used
    // verilator lint_on UNUSEDSIGNAL
    input  logic           i_snapshot,                // in step with the increments below
    input  logic           i_clear,
    output logic    [63:0] o_snap      [    HIST_N]
);

  // CONSTANTS
  localparam int TX_SIZE_FIRST = 0;
  localparam int RX_SIZE_FIRST = SIZE_BINS;
  localparam int GAP_FIRST = 2 * SIZE_BINS;
  localparam int INC_W = $clog2(STAT_LANES + 1);
  localparam int BIN_W = 4;

  localparam logic [BIN_W-1:0] BIN_RUNT = 4'd7;
  localparam logic [BIN_W-1:0] BIN_OVERSIZE = 4'd8;
  localparam logic [LEN_W-1:0] LEN_RUNT = LEN_W'(FRAME_MIN);
  localparam logic [LEN_W-1:0] LEN_TX_MAX = LEN_W'(FRAME_MAX);

  // BIN CHOICE
  // Runts and oversize frames go to their own bins whatever their length.
  function automatic logic [BIN_W-1:0] size_bin(input logic [LEN_W-1:0] len, input logic runt,
                                                input logic oversize);
    logic [BIN_W-1:0] bin;
    if (runt) bin = BIN_RUNT;
    else if (oversize) bin = BIN_OVERSIZE;
    else if (len <= 14'd64) bin = 4'd0;
    else if (len <= 14'd127) bin = 4'd1;
    else if (len <= 14'd255) bin = 4'd2;
    else if (len <= 14'd511) bin = 4'd3;
    else if (len <= 14'd1023) bin = 4'd4;
    else if (len <= 14'd1518) bin = 4'd5;
    else bin = 4'd6;
    return bin;
  endfunction

  function automatic logic [BIN_W-1:0] gap_bin(input logic [15:0] gap);
    logic [BIN_W-1:0] bin;
    if (gap <= 16'd4) bin = 4'd0;
    else if (gap <= 16'd19) bin = 4'd1;
    else if (gap <= 16'd63) bin = 4'd2;
    else if (gap <= 16'd255) bin = 4'd3;
    else if (gap <= 16'd1023) bin = 4'd4;
    else if (gap <= 16'd4095) bin = 4'd5;
    else if (gap <= 16'd16383) bin = 4'd6;
    else if (gap <= 16'd65534) bin = 4'd7;
    else bin = 4'd8;
    return bin;
  endfunction

  // INCREMENTS
  // Each bin counts the lanes that fall in it, registered like the counters'
  // events so that a snapshot and a clear meet both in the same cycle.
  logic [INC_W-1:0] inc_nxt[HIST_N];
  logic [INC_W-1:0] inc_r  [HIST_N];

  always_comb begin
    logic [BIN_W-1:0] tx_bin;
    logic [BIN_W-1:0] rx_bin[STAT_LANES];
    logic [BIN_W-1:0] gap_index[STAT_LANES];

    tx_bin = size_bin(i_tx_evt.len, i_tx_evt.len < LEN_RUNT, i_tx_evt.len > LEN_TX_MAX);
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      rx_bin[lane] =
          size_bin(i_stat_rec[lane].len, i_stat_rec[lane].runt, i_stat_rec[lane].oversize);
      gap_index[lane] = gap_bin(i_stat_rec[lane].gap);
    end

    for (int bin = 0; bin < SIZE_BINS; bin++) begin
      inc_nxt[TX_SIZE_FIRST+bin] = INC_W'(i_tx_evt.valid && (tx_bin == BIN_W'(bin)));
      inc_nxt[RX_SIZE_FIRST+bin] = '0;
      for (int lane = 0; lane < STAT_LANES; lane++) begin
        inc_nxt[RX_SIZE_FIRST+bin] += INC_W'(i_stat_valid[lane] && (rx_bin[lane] == BIN_W'(bin)));
      end
    end
    for (int bin = 0; bin < GAP_BINS; bin++) begin
      inc_nxt[GAP_FIRST+bin] = '0;
      for (int lane = 0; lane < STAT_LANES; lane++) begin
        inc_nxt[GAP_FIRST+bin] += INC_W'(i_stat_valid[lane] && (gap_index[lane] == BIN_W'(bin)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < HIST_N; index++) inc_r[index] <= '0;
    end else begin
      inc_r <= inc_nxt;
    end
  end

  // BINS AND SNAPSHOT
  logic [63:0] value[HIST_N];

  for (genvar index = 0; index < HIST_N; index++) begin : g_bin
    vt_pstat_counter #(
        .INC_W(INC_W)
    ) u_counter (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_inc    (inc_r[index]),
        .i_restart(i_clear),
        .o_value  (value[index])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_snap[index] <= '0;
      end else if (i_snapshot) begin
        o_snap[index] <= value[index];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int tx_sum;
  int rx_sum;
  int gap_sum;
  int lanes;

  always_comb begin
    tx_sum  = 0;
    rx_sum  = 0;
    gap_sum = 0;
    lanes   = 0;
    for (int bin = 0; bin < SIZE_BINS; bin++) begin
      tx_sum += int'(inc_nxt[TX_SIZE_FIRST+bin]);
      rx_sum += int'(inc_nxt[RX_SIZE_FIRST+bin]);
    end
    for (int bin = 0; bin < GAP_BINS; bin++) gap_sum += int'(inc_nxt[GAP_FIRST+bin]);
    for (int lane = 0; lane < STAT_LANES; lane++) lanes += int'(i_stat_valid[lane]);
  end

  // Every frame lands in exactly one bin of each of its histograms.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tx_sum == int'(i_tx_evt.valid)) && (rx_sum == lanes) && (gap_sum == lanes))
  else $error("vt_pstat_hist: a frame in no bin or in two");
`endif

endmodule
