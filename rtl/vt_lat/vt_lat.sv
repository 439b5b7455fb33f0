// Latency and delay variation per stream.
module vt_lat
  import vt_pkg::*;
  import vt_an_pkg::*;
  import vt_lat_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_rec_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  rx_rec_t   i_rec,          // lengths, flags and the sequence belong to other units
    // verilator lint_on UNUSEDSIGNAL
    input  an_edges_t i_edges,
    input  logic      i_state_clear,
    input  logic      i_cnt_clear,
    input  logic      i_snapshot,
    input  win_req_t  i_win_req,
    output win_rsp_t  o_win_rsp,
    output logic      o_range_err     // tracked record of 3 cycles ago, latency invalid
);

  // STATE
  an_edges_t edges_r[1:PRE_N];  // edges of the records in each stage ahead of stage 0

  lat_op_t entry_nxt;
  lat_op_t entry;
  lat_op_t [WB:1] stage_op;
  lat_state_t [WB:1] stage_work;
  logic ram_we;
  logic snap_hold;

  // HOST WINDOW
  logic read_in;
  logic read_hist;
  logic [STREAM_W-1:0] read_stream;
  // verilator lint_off UNUSEDSIGNAL
  logic [STREAM_W-1:0] ram_stream;  // the RAMs are read from the pipeline here
  // verilator lint_on UNUSEDSIGNAL
  logic [WORD_W-1:0] read_word;
  logic [31:0] answer;

  assign answer = stage_op[WB].hist ? bin_select(
      stage_work[WB].hist_high, stage_work[WB].hist_low, stage_op[WB].word
  ) : word_select(
      stage_work[WB], stage_op[WB].word
  );

  vt_an_window #(
      .UNIT_SELECT(1'b1),
      .HIST_WINDOW(1'b1)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_win_req     (i_win_req),
      .i_rec_valid   (i_rec_valid),
      .i_hold        (snap_hold),
      .i_answer_valid(stage_op[WB].read),
      .i_answer_data (answer),
      .o_read        (read_in),
      .o_read_stream (read_stream),
      .o_ram_stream  (ram_stream),
      .o_read_word   (read_word),
      .o_read_hist   (read_hist),
      .o_win_rsp     (o_win_rsp)
  );

  // LATENCY
  logic diff_track;
  logic diff_read;
  logic diff_hist;
  logic [STREAM_W-1:0] diff_index;
  logic [WORD_W-1:0] diff_word;
  logic diff_lat_ok;
  logic [LAT_W-1:0] diff_lat;

  vt_lat_diff u_diff (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (i_rec_valid),
      .i_rec        (i_rec),
      .i_read       (read_in),
      .i_read_stream(read_stream),
      .i_read_word  (read_word),
      .i_read_hist  (read_hist),
      .o_track      (diff_track),
      .o_read       (diff_read),
      .o_hist       (diff_hist),
      .o_index      (diff_index),
      .o_word       (diff_word),
      .o_lat_ok     (diff_lat_ok),
      .o_lat        (diff_lat)
  );

  always_comb begin
    entry_nxt = '0;
    entry_nxt.track = diff_track;
    entry_nxt.read = diff_read;
    entry_nxt.hist = diff_hist;
    entry_nxt.index = diff_index;
    entry_nxt.word = diff_word;
    entry_nxt.lat_ok = diff_lat_ok;
    entry_nxt.lat = diff_lat;
  end

  // STAGE 0: HISTOGRAM EDGES
  // The edges are delayed by PRE_N cycles like the clears, to keep their
  // order with records.
  lat_op_t entry_op;

  always_comb begin
    entry_op = entry;
    for (int i = 0; i < AN_EDGES; i++) begin
      entry_op.edge_below[i] = (edges_r[PRE_N][i] <= entry.lat[LAT_W-1:RX_FRAC_W]);
    end
  end

  // STAGE 1: HISTOGRAM BIN
  lat_op_t base_op;
  lat_state_t base_work;

  always_comb begin
    base_op = stage_op[1];
    base_op.bin = count_edges(stage_op[1].edge_below);
  end

  // STAGES 2 TO 6
  lat_op_t [WB-1:ST_FIRST] update_op;
  lat_state_t [WB-1:ST_FIRST] update_work;

  vt_lat_update u_update (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_op   (stage_op[WB-1:ST_FIRST]),
      .i_work (stage_work[WB:ST_FIRST]),
      .o_op   (update_op),
      .o_work (update_work)
  );

  // PIPELINE
  vt_an_pipe #(
      .ENTRY_T     (lat_op_t),
      .OP_T        (lat_op_t),
      .STATE_T     (lat_state_t),
      .WB          (WB),
      .CLEAR_DELAY (PRE_N),
      .GROUP_STAGE (ST_FIRST),
      .GROUPS      (GROUPS),
      .GROUP_FIELDS(GROUP_FIELDS),
      .COUNT_KEEP  (COUNT_KEEP),
      .COUNT_START (COUNT_START)
  ) u_pipe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_state_clear(i_state_clear),
      .i_count_clear(i_cnt_clear),
      .i_snapshot   (i_snapshot),
      .i_entry      (entry_nxt),
      .i_snap_stream(entry_nxt.index),
      .o_entry      (entry),
      .i_entry_op   (entry_op),
      .i_start_row  (COUNT_START),
      .o_base_work  (base_work),
      .i_base_op    (base_op),
      .i_base_work  (base_work),
      .i_update_op  (update_op),
      .i_update_work(update_work),
      .o_op         (stage_op),
      .o_work       (stage_work),
      .o_hold       (snap_hold),
      .o_write      (ram_we)
  );

  // REGISTERS
  always_ff @(posedge i_clk) begin
    edges_r[1] <= i_edges;
    for (int j = 2; j <= PRE_N; j++) begin
      edges_r[j] <= edges_r[j-1];
    end
  end

  // LATENCY VERDICT
  assign o_range_err = entry.track && !entry.lat_ok;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_we && ({stage_work[WB].count_high, stage_work[WB].count_low} != '0) |->
      (stage_work[WB].lat_min <= stage_work[WB].lat_max))
  else $error("vt_lat: latency minimum above maximum");

  // One record a cycle, none lost: each tracked record reaches write-back
  // PRE_N + WB cycles after it arrives
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rec_valid && i_rec.sig_ok && (i_rec.stream < SIG_SID_W'(RX_STREAMS))) |->
      ##(PRE_N + WB) stage_op[WB].track)
  else $error("vt_lat: record lost before write-back");
`endif

endmodule
