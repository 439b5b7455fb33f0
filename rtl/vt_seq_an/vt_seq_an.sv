// Sequence analyzer: per-stream classification with forwarding.
module vt_seq_an
  import vt_pkg::*;
  import vt_an_pkg::*;
  import vt_seq_an_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_rec_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  rx_rec_t      i_rec,          // lengths, flags and stamps belong to other units
    input  an_cfg_t      i_cfg,          // only the first sequence is used here
    // verilator lint_on UNUSEDSIGNAL
    input  logic         i_state_clear,
    input  logic         i_cnt_clear,
    input  logic         i_snapshot,
    input  win_req_t     i_win_req,
    output win_rsp_t     o_win_rsp,
    output seq_verdict_t o_verdict
);

  // STATE
  logic [RX_STREAMS-1:0] state_valid;
  logic [RX_STREAMS-1:0] count_valid;
  logic [EPOCH_W-1:0] state_epoch;
  logic [EPOCH_W-1:0] count_epoch;
  logic [STATE_W-1:0] ram_rdata;
  logic ram_we;
  logic [STATE_W-1:0] snap_rdata;
  logic snap_hold;
  logic read_copied;
  logic read_state_valid;
  logic read_count_valid;

  seq_op_t op_r[1:WB];
  seq_op_t op_nxt[0:WB-1];
  seq_state_t work_r[1:WB];
  seq_state_t work_nxt[0:WB-1];
  an_tag_t [WB:1] stage_tag;

  always_comb begin
    for (int k = 1; k <= WB; k++) begin
      stage_tag[k] = '{
          op_r[k].track,
          op_r[k].stream[STREAM_W-1:0],
          op_r[k].state_epoch,
          op_r[k].count_epoch
      };
    end
  end

  // HOST WINDOW
  logic read_in;
  logic [STREAM_W-1:0] read_stream;
  logic [STREAM_W-1:0] ram_stream;
  logic [WORD_W-1:0] read_word;
  // verilator lint_off UNUSEDSIGNAL
  logic read_hist;  // the histogram window belongs to the latency unit
  // verilator lint_on UNUSEDSIGNAL

  vt_an_window #(
      .UNIT_SELECT(1'b0)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_win_req     (i_win_req),
      .i_rec_valid   (i_rec_valid),
      .i_hold        (snap_hold),
      .i_answer_valid(op_r[WB].read),
      .i_answer_data (word_select(work_r[WB], op_r[WB].word)),
      .o_read        (read_in),
      .o_read_stream (read_stream),
      .o_ram_stream  (ram_stream),
      .o_read_word   (read_word),
      .o_read_hist   (read_hist),
      .o_win_rsp     (o_win_rsp)
  );

  // ENTRY
  // Records and host reads are registered before stage 0, together with the
  // clears, the snapshot and the first sequence, so that the unit works as
  // before one cycle later. The state RAMs take the address of the entry as
  // it is registered, which keeps the record valid and the bank choice off
  // their macro pins.

  seq_entry_t entry_nxt;
  seq_entry_t entry_r;
  logic       state_clear_r;
  logic       cnt_clear_r;
  logic       snapshot_r;

  always_comb begin
    entry_nxt = '0;
    entry_nxt.rec = i_rec_valid;
    entry_nxt.track = i_rec_valid && i_rec.sig_ok && (i_rec.stream < STREAM_LIMIT);
    entry_nxt.read = read_in;
    entry_nxt.stream = read_in ? SIG_SID_W'(read_stream) : i_rec.stream;
    // The RAM row is picked by the record valid alone, so that the snapshot
    // hold of host reads stays off the live-value table of the RAM. The read
    // stream comes from a register of the RAMs' own, because the stream
    // register of the window also drives the flag lookups.
    entry_nxt.index = i_rec_valid ? i_rec.stream[STREAM_W-1:0] : ram_stream;
    entry_nxt.seq = i_rec.seq;
    entry_nxt.word = read_word;
    entry_nxt.first_seq = i_cfg.first_seq;
    if (!i_rec_valid) begin
      entry_nxt.cls = SEQ_NONE;
    end else if (!i_rec.sig_ok) begin
      entry_nxt.cls = SEQ_NONE;
    end else if (!entry_nxt.track) begin
      entry_nxt.cls = SEQ_UNTRACKED;
    end else begin
      entry_nxt.cls = SEQ_IN_ORDER;
    end
  end

  // STAGES 0 AND 1
  seq_op_t match_op;
  seq_op_t base_op;
  seq_state_t match_work;
  seq_state_t base_work;
  seq_state_t [WB:1] stage_work;
  logic [SEQ_LOW_W-1:0] diff_expected_low;

  vt_seq_an_head u_head (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_entry           (entry_r),
      .i_snapshot        (snapshot_r),
      .i_state_clear     (state_clear_r),
      .i_count_clear     (cnt_clear_r),
      .i_state_epoch     (state_epoch),
      .i_count_epoch     (count_epoch),
      .i_state_valid     (state_valid),
      .i_count_valid     (count_valid),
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
      .i_diff_op         (op_r[ST_DIFF]),
      .i_window_op       (op_r[ST_WINDOW]),
      .i_expected_low    (diff_expected_low),
      .o_base_op         (base_op),
      .o_base_work       (base_work)
  );

  // STAGES 2 TO 6
  seq_op_t [WB-1:ST_DIFF] update_op_in;
  seq_op_t [WB-1:ST_DIFF] update_op;
  seq_state_t [WB-1:ST_DIFF] update_work;

  always_comb begin
    for (int k = 1; k <= WB; k++) begin
      stage_work[k] = work_r[k];
    end
    for (int k = ST_DIFF; k < WB; k++) begin
      update_op_in[k] = op_r[k];
    end

    op_nxt[0]   = match_op;
    work_nxt[0] = match_work;
    op_nxt[1]   = base_op;
    work_nxt[1] = base_work;
    for (int k = ST_DIFF; k < WB; k++) begin
      op_nxt[k]   = update_op[k];
      work_nxt[k] = update_work[k];
    end
  end

  vt_seq_an_update u_update (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_op          (update_op_in),
      .i_work        (stage_work[WB:ST_DIFF]),
      .o_op          (update_op),
      .o_work        (update_work),
      .o_expected_low(diff_expected_low)
  );

  // STAGE 7: WRITE BACK

  vt_an_state #(
      .WIDTH(STATE_W)
  ) u_state (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state_clear     (state_clear_r),
      .i_count_clear     (cnt_clear_r),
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
      .i_snapshot        (snapshot_r),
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
      .i_read_next       (read_in),
      .i_ram_stream_next (ram_stream),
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
          snapshot_r,
          op_nxt[j-1].state_epoch,
          op_nxt[j-1].count_epoch,
          state_epoch,
          count_epoch
      );
    end

    if (!i_rst_n) begin
      state_clear_r <= 1'b0;
      cnt_clear_r <= 1'b0;
      snapshot_r <= 1'b0;
      entry_r.rec <= 1'b0;
      entry_r.track <= 1'b0;
      entry_r.read <= 1'b0;
      for (int j = 1; j <= WB; j++) begin
        op_r[j].rec   <= 1'b0;
        op_r[j].track <= 1'b0;
        op_r[j].read  <= 1'b0;
      end
    end else begin
      state_clear_r <= i_state_clear;
      cnt_clear_r <= i_cnt_clear;
      snapshot_r <= i_snapshot;
    end
  end

  // OUTPUTS
  always_comb begin
    o_verdict = '0;
    o_verdict.valid = op_r[ST_VERDICT].rec;
    o_verdict.stream = op_r[ST_VERDICT].stream;
    o_verdict.cls = op_r[ST_VERDICT].cls;
    o_verdict.lost_added = op_r[ST_VERDICT].lost_added;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  generate
    for (genvar j = 1; j <= WB; j++) begin : g_stage_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (op_r[j].track || op_r[j].read) |-> $onehot0(
          op_r[j].fwd
      ))
      else $error("vt_seq_an: forward select of stage %0d not one-hot", j);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          op_r[j].track |-> op_r[j].rec && !op_r[j].read)
      else $error("vt_seq_an: record and read share stage %0d", j);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          op_r[j].track |-> (op_r[j].stream < STREAM_LIMIT))
      else $error("vt_seq_an: tracked stream out of range in stage %0d", j);
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> (work_r[WB].fill <= FILL_FULL))
  else $error("vt_seq_an: fill count above the window size");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_verdict.valid))
  else $error("vt_seq_an: unknown verdict valid");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict.valid |-> !$isunknown(
      {o_verdict.cls, o_verdict.stream}
  ))
  else $error("vt_seq_an: unknown verdict");

  // One record a cycle, none lost: each gives its verdict after the entry
  // stage and ST_VERDICT stages
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid |-> ##(ST_VERDICT + 1) o_verdict.valid)
  else $error("vt_seq_an: record without a verdict");
`endif

endmodule
