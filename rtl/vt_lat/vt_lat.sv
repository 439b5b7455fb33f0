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
  logic [RX_STREAMS-1:0] state_valid;
  logic [RX_STREAMS-1:0] count_valid;
  logic [EPOCH_W-1:0] state_epoch;
  logic [EPOCH_W-1:0] count_epoch;
  logic [PRE_N-1:0] state_clear_r;
  logic [PRE_N-1:0] count_clear_r;
  logic [PRE_N-1:0] snapshot_r;
  an_edges_t edges_r[1:PRE_N];  // edges of the records in each stage ahead of stage 0

  lat_op_t entry_r;
  lat_op_t entry_nxt;
  lat_op_t op_r[1:WB];
  lat_op_t op_nxt[0:WB-1];
  lat_state_t work_r[1:WB];
  lat_state_t work_nxt[0:WB-1];
  an_tag_t [WB:1] stage_tag;

  logic clear_state;
  logic clear_count;
  logic snapshot;
  logic [STATE_W-1:0] ram_rdata;
  logic ram_we;
  logic [STATE_W-1:0] snap_rdata;
  logic snap_hold;
  logic read_copied;
  logic read_state_valid;
  logic read_count_valid;

  always_comb begin
    for (int k = 1; k <= WB; k++) begin
      stage_tag[k] = '{op_r[k].track, op_r[k].index, op_r[k].state_epoch, op_r[k].count_epoch};
    end
  end

  // Clears and records meet the state pipeline PRE_N cycles after
  // acceptance, so the clears, the snapshot and the histogram edges are
  // delayed to keep their order with records.
  assign clear_state = state_clear_r[PRE_N-1];
  assign clear_count = count_clear_r[PRE_N-1];
  assign snapshot = snapshot_r[PRE_N-1];

  // HOST WINDOW
  logic read_in;
  logic read_hist;
  logic [STREAM_W-1:0] read_stream;
  // verilator lint_off UNUSEDSIGNAL
  logic [STREAM_W-1:0] ram_stream;  // the RAMs are read from the pipeline here
  // verilator lint_on UNUSEDSIGNAL
  logic [WORD_W-1:0] read_word;
  logic [31:0] answer;

  assign answer = op_r[WB].hist ? bin_select(
      work_r[WB].hist_high, work_r[WB].hist_low, op_r[WB].word
  ) : word_select(
      work_r[WB], op_r[WB].word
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
      .i_answer_valid(op_r[WB].read),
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

  // STAGES 0 AND 1
  lat_op_t match_op;
  lat_op_t base_op;
  lat_state_t match_work;
  lat_state_t base_work;
  lat_state_t [WB:1] stage_work;

  vt_lat_head u_head (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_entry           (entry_r),
      .i_snapshot        (snapshot),
      .i_state_clear     (clear_state),
      .i_count_clear     (clear_count),
      .i_state_epoch     (state_epoch),
      .i_count_epoch     (count_epoch),
      .i_state_valid     (state_valid),
      .i_count_valid     (count_valid),
      .i_edges           (edges_r[PRE_N]),
      .i_stage_tag       (stage_tag),
      .o_match_op        (match_op),
      .o_match_work      (match_work),
      .i_base_op         (op_r[1]),
      .i_work            (stage_work),
      .i_ram_rdata       (ram_rdata),
      .i_snap_rdata      (snap_rdata),
      .i_read_copied     (read_copied),
      .i_read_state_valid(read_state_valid),
      .i_read_count_valid(read_count_valid),
      .o_base_op         (base_op),
      .o_base_work       (base_work)
  );

  // STAGES 2 TO 6
  lat_op_t [WB-1:ST_FIRST] update_op_in;
  lat_op_t [WB-1:ST_FIRST] update_op;
  lat_state_t [WB-1:ST_FIRST] update_work;

  always_comb begin
    for (int k = 1; k <= WB; k++) begin
      stage_work[k] = work_r[k];
    end
    for (int k = ST_FIRST; k < WB; k++) begin
      update_op_in[k] = op_r[k];
    end

    op_nxt[0]   = match_op;
    work_nxt[0] = match_work;
    op_nxt[1]   = base_op;
    work_nxt[1] = base_work;
    for (int k = ST_FIRST; k < WB; k++) begin
      op_nxt[k]   = update_op[k];
      work_nxt[k] = update_work[k];
    end
  end

  vt_lat_update u_update (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_op   (update_op_in),
      .i_work (stage_work[WB:ST_FIRST]),
      .o_op   (update_op),
      .o_work (update_work)
  );

  // STAGE 7: WRITE BACK
  vt_an_state #(
      .WIDTH(STATE_W)
  ) u_state (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state_clear     (clear_state),
      .i_count_clear     (clear_count),
      .o_state_epoch     (state_epoch),
      .o_count_epoch     (count_epoch),
      .o_state_valid     (state_valid),
      .o_count_valid     (count_valid),
      .i_read_next       (entry_nxt.track || entry_nxt.read),
      .i_read_stream_next(entry_nxt.index),
      .o_read_data       (ram_rdata),
      .i_next_tag        (stage_tag[WB-1]),
      .i_write_tag       (stage_tag[WB]),
      .i_write_data      (work_r[WB]),
      .o_write           (ram_we)
  );

  // SNAPSHOT
  vt_an_snap #(
      .WIDTH(STATE_W),
      .WB   (WB)
  ) u_snap (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_request         (i_snapshot),
      .i_snapshot        (snapshot),
      .i_state_epoch     (state_epoch),
      .i_count_epoch     (count_epoch),
      .i_state_valid     (state_valid),
      .i_count_valid     (count_valid),
      .i_ram_rdata       (ram_rdata),
      .i_write_tag       (stage_tag[WB]),
      .i_next_stream     (stage_tag[WB-1].stream),
      .i_write_snap      (op_r[WB].snap),
      .i_write_data      (work_r[WB]),
      .i_read            (entry_r.read),
      .i_read_stream     (entry_r.index),
      .i_read_next       (entry_nxt.read),
      .i_ram_stream_next (entry_nxt.index),
      .o_hold            (snap_hold),
      .o_read_copied     (read_copied),
      .o_read_state_valid(read_state_valid),
      .o_read_count_valid(read_count_valid),
      .o_read_data       (snap_rdata)
  );

  // REGISTERS
  // Ops past stage 0 in the cycle of a snapshot were accepted before it.
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
    edges_r[1] <= i_edges;
    for (int j = 2; j <= PRE_N; j++) begin
      edges_r[j] <= edges_r[j-1];
    end
    for (int j = 1; j <= WB; j++) begin
      op_r[j]   <= op_nxt[j-1];
      work_r[j] <= work_nxt[j-1];
    end
    for (int j = 2; j <= WB; j++) begin
      op_r[j].next_keep  <= op_nxt[j-1].fwd[1] && op_nxt[j-1].fwd_count;
      op_r[j].next_clear <= op_nxt[j-1].fwd[1] && !op_nxt[j-1].fwd_count;
    end
    for (int j = 2; j <= WB; j++) begin
      op_r[j].snap <= snap_mark(
          op_nxt[j-1].snap,
          snapshot,
          op_nxt[j-1].state_epoch,
          op_nxt[j-1].count_epoch,
          state_epoch,
          count_epoch
      );
    end

    if (!i_rst_n) begin
      state_clear_r <= '0;
      count_clear_r <= '0;
      snapshot_r <= '0;
      entry_r.track <= 1'b0;
      entry_r.read <= 1'b0;
      for (int j = 1; j <= WB; j++) begin
        op_r[j].track <= 1'b0;
        op_r[j].read  <= 1'b0;
      end
    end else begin
      state_clear_r <= {state_clear_r[PRE_N-2:0], i_state_clear};
      count_clear_r <= {count_clear_r[PRE_N-2:0], i_cnt_clear};
      snapshot_r <= {snapshot_r[PRE_N-2:0], i_snapshot};
    end
  end

  // LATENCY VERDICT
  assign o_range_err = entry_r.track && !entry_r.lat_ok;

  // ASSERTIONS
`ifndef SYNTHESIS
  generate
    for (genvar j = 1; j <= WB; j++) begin : g_stage_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (op_r[j].track || op_r[j].read) |-> $onehot0(
          op_r[j].fwd
      ))
      else $error("vt_lat: forward select of stage %0d not one-hot", j);
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(op_r[j].track && op_r[j].read))
      else $error("vt_lat: record and read share stage %0d", j);
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_we && ({work_r[WB].count_high, work_r[WB].count_low} != '0) |->
      (work_r[WB].lat_min <= work_r[WB].lat_max))
  else $error("vt_lat: latency minimum above maximum");

  // One record a cycle, none lost: each tracked record reaches write-back
  // PRE_N + WB cycles after it arrives
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rec_valid && i_rec.sig_ok && (i_rec.stream < SIG_SID_W'(RX_STREAMS))) |->
      ##(PRE_N + WB) op_r[WB].track)
  else $error("vt_lat: record lost before write-back");
`endif

endmodule
