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
  seq_op_t [WB:1] stage_op;
  seq_state_t [WB:1] stage_work;
  logic ram_we;
  logic snap_hold;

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
      .i_answer_valid(stage_op[WB].read),
      .i_answer_data (word_select(stage_work[WB], stage_op[WB].word)),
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
  // verilator lint_off UNUSEDSIGNAL
  seq_entry_t entry;  // its RAM row is used by the pipeline alone
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    entry_nxt = '0;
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

  // A record of any kind gives a verdict, so its valid travels beside the
  // ops to the verdict stage.
  logic [ST_VERDICT:0] rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_r <= '0;
    end else begin
      rec_r <= {rec_r[ST_VERDICT-1:0], i_rec_valid};
    end
  end

  // STAGE 0: RECORD FIELDS
  seq_op_t entry_op;

  always_comb begin
    entry_op = '0;
    entry_op.track = entry.track;
    entry_op.read = entry.read;
    {entry_op.stream_high, entry_op.index} = entry.stream;
    entry_op.seq = entry.seq;
    entry_op.word = entry.word;
    entry_op.first_seq = entry.first_seq;
    entry_op.cls = entry.cls;
  end

  // STAGE 1: START ROW AND EXPECTED SEQUENCE
  seq_op_t base_op;
  seq_state_t base_work;
  seq_state_t forward_work;
  seq_state_t start_row;
  logic [SEQ_LOW_W-1:0] diff_expected_low;

  always_comb begin
    start_row = '0;
    start_row.expected = stage_op[1].first_seq;
    start_row.window = '1;
    start_row.fill = FILL_FULL;
  end

  always_comb begin
    seq_op_t op;
    seq_state_t work;

    op   = stage_op[1];
    work = forward_work;

    // X of an older update is final once it has passed stage 3, and the one
    // in stage 3 is formed here from its own fields.
    if (op.fwd[ST_WINDOW-1]) begin
      work.expected = expected_after(stage_op[ST_WINDOW]);
    end
    for (int older = ST_WINDOW + 1; older <= WB; older++) begin
      if (op.fwd[older-1]) begin
        work.expected = stage_work[older].expected;
      end
    end

    op.seq_next = op.seq + 1'b1;

    // The 32-bit difference of stage 2 is split over two stages, because the
    // loop on X must close in one cycle. The low bits are few, because they
    // wait for the whole base state of this stage. The update one stage ahead either
    // advanced X to its s + 1 or left it at its own old X.
    {op.own_borrow, op.own_low} = {1'b0, op.seq[SEQ_LOW_W-1:0]} -
        {1'b0, work.expected[SEQ_LOW_W-1:0]};
    {op.adv_borrow, op.adv_low} = {1'b0, op.seq[SEQ_LOW_W-1:0]} -
        {1'b0, stage_op[ST_DIFF].seq_next[SEQ_LOW_W-1:0]};
    {op.keep_borrow, op.keep_low} = {1'b0, op.seq[SEQ_LOW_W-1:0]} - {1'b0, diff_expected_low};
    base_op = op;
    base_work = work;
  end

  // STAGES 2 TO 6
  seq_op_t [WB-1:ST_DIFF] update_op;
  seq_state_t [WB-1:ST_DIFF] update_work;

  vt_seq_an_update u_update (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_op          (stage_op[WB-1:ST_DIFF]),
      .i_work        (stage_work[WB:ST_DIFF]),
      .o_op          (update_op),
      .o_work        (update_work),
      .o_expected_low(diff_expected_low)
  );

  // PIPELINE
  vt_an_pipe #(
      .ENTRY_T     (seq_entry_t),
      .OP_T        (seq_op_t),
      .STATE_T     (seq_state_t),
      .WB          (WB),
      .CLEAR_DELAY (1),
      .GROUP_STAGE (ST_WINDOW),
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
      .i_snap_stream(ram_stream),
      .o_entry      (entry),
      .i_entry_op   (entry_op),
      .i_start_row  (start_row),
      .o_base_work  (forward_work),
      .i_base_op    (base_op),
      .i_base_work  (base_work),
      .i_update_op  (update_op),
      .i_update_work(update_work),
      .o_op         (stage_op),
      .o_work       (stage_work),
      .o_hold       (snap_hold),
      .o_write      (ram_we)
  );

  // OUTPUTS
  always_comb begin
    o_verdict = '0;
    o_verdict.valid = rec_r[ST_VERDICT];
    o_verdict.stream = {stage_op[ST_VERDICT].stream_high, stage_op[ST_VERDICT].index};
    o_verdict.cls = stage_op[ST_VERDICT].cls;
    o_verdict.lost_added = stage_op[ST_VERDICT].lost_added;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  generate
    for (genvar j = 1; j <= ST_VERDICT; j++) begin : g_record_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_op[j].track |-> rec_r[j])
      else $error("vt_seq_an: tracked op without a record in stage %0d", j);
    end
    for (genvar j = 1; j <= WB; j++) begin : g_stage_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          stage_op[j].track |-> ({stage_op[j].stream_high, stage_op[j].index} < STREAM_LIMIT))
      else $error("vt_seq_an: tracked stream out of range in stage %0d", j);
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> (stage_work[WB].fill <= FILL_FULL))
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
