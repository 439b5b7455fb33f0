// Stages 0 and 1 of the sequence analyzer: forwarding match and base state.
module vt_seq_an_head
  import vt_pkg::*;
  import vt_an_pkg::*;
  import vt_seq_an_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // stage 0
    input seq_entry_t i_entry,
    input logic i_snapshot,
    input logic i_state_clear,
    input logic i_count_clear,
    input logic [EPOCH_W-1:0] i_state_epoch,
    input logic [EPOCH_W-1:0] i_count_epoch,
    input logic [RX_STREAMS-1:0] i_state_valid,
    input logic [RX_STREAMS-1:0] i_count_valid,
    input an_tag_t [WB:1] i_stage_tag,
    output seq_op_t o_match_op,
    output seq_state_t o_match_work,
    // stage 1
    input seq_op_t i_base_op,
    input seq_state_t [WB:1] i_work,
    input logic [STATE_W-1:0] i_ram_rdata,
    input logic [STATE_W-1:0] i_snap_rdata,
    input logic i_read_copied,
    input logic i_read_state_valid,
    input logic i_read_count_valid,
    // verilator lint_off UNUSEDSIGNAL
    input seq_op_t i_diff_op,  // op in stage 2, only its s + 1
    input seq_op_t i_window_op,  // op in stage 3, for its new X
    // verilator lint_on UNUSEDSIGNAL
    input logic [SEQ_LOW_W-1:0] i_expected_low,  // low bits of X before the op in stage 2
    output seq_op_t o_base_op,
    output seq_state_t o_base_work
);

  // STAGE 0: ACCEPT, MATCH, RAM READ
  // A record in the cycle of a snapshot written with a clear is taken after
  // the clear too, so that the snapshot and the clear cut at one point and
  // the record is counted once.
  logic cut_state;
  logic cut_count;
  logic [EPOCH_W-1:0] entry_state_epoch;
  logic [EPOCH_W-1:0] entry_count_epoch;

  assign cut_state = i_snapshot && i_state_clear;
  assign cut_count = i_snapshot && i_count_clear;
  assign entry_state_epoch = i_state_epoch + EPOCH_W'(cut_state);
  assign entry_count_epoch = i_count_epoch + EPOCH_W'(cut_count);

  logic [WB:1] fwd;
  logic fwd_count;

  // Reads take the snapshot, never an update in flight.
  vt_an_forward #(
      .WB(WB)
  ) u_forward (
      .i_enable     (i_entry.track),
      .i_stream     (i_entry.index),
      .i_state_epoch(entry_state_epoch),
      .i_count_epoch(entry_count_epoch),
      .i_stage      (i_stage_tag),
      .o_fwd        (fwd),
      .o_fwd_count  (fwd_count)
  );

  always_comb begin
    seq_op_t op;

    op = '0;
    op.rec = i_entry.rec;
    op.track = i_entry.track;
    op.read = i_entry.read;
    op.stream = i_entry.stream;
    op.seq = i_entry.seq;
    op.word = i_entry.word;
    op.state_epoch = entry_state_epoch;
    op.count_epoch = entry_count_epoch;
    // A host read takes the valid flags of the snapshot in stage 1, so only
    // the record's stream is looked up here.
    op.state_valid = i_state_valid[i_entry.index];
    op.count_valid = i_count_valid[i_entry.index];
    op.state_valid = op.state_valid && !cut_state;
    op.count_valid = (op.count_valid || cut_state) && !cut_count;
    op.first_seq = i_entry.first_seq;
    op.fwd = fwd;
    op.fwd_count = fwd_count;
    op.captured = fwd[WB];
    op.cls = i_entry.cls;
    o_match_op = op;

    // The update leaving WB this cycle is not in the RAM read data.
    o_match_work = count_mask(i_work[WB], op.fwd_count);
  end

  // STAGE 1: BASE STATE
  // A host read takes the stream's saved row once it is copied, and the live
  // row before that, with the valid flags of the snapshot.
  always_comb begin
    seq_op_t op;
    seq_state_t ram_state;
    seq_state_t work;
    logic state_valid_base;
    logic count_valid_base;

    op = i_base_op;
    ram_state = seq_state_t'((op.read && i_read_copied) ? i_snap_rdata : i_ram_rdata);
    state_valid_base = op.read ? i_read_state_valid : op.state_valid;
    count_valid_base = op.read ? i_read_count_valid : op.count_valid;

    if (op.captured) begin
      work = i_work[1];
    end else if (!state_valid_base) begin
      work = '0;
      work.expected = op.first_seq;
      work.window = '1;
      work.fill = FILL_FULL;
      work = count_mask(work, count_valid_base);
    end else begin
      work = count_mask(ram_state, count_valid_base);
    end

    for (int group = 0; group < GROUPS; group++) begin
      for (int older = ST_WINDOW + group + 1; older <= WB; older++) begin
        if (op.fwd[older-1]) begin
          work = merge(work, count_mask(i_work[older], op.fwd_count), group_mask(group));
        end
      end
    end

    // X of an older update is final once it has passed stage 3, and the one
    // in stage 3 is formed here from its own fields.
    if (op.fwd[ST_WINDOW-1]) begin
      work.expected = expected_after(i_window_op);
    end
    for (int older = ST_WINDOW + 1; older <= WB; older++) begin
      if (op.fwd[older-1]) begin
        work.expected = i_work[older].expected;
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
        {1'b0, i_diff_op.seq_next[SEQ_LOW_W-1:0]};
    {op.keep_borrow, op.keep_low} = {1'b0, op.seq[SEQ_LOW_W-1:0]} - {1'b0, i_expected_low};
    o_base_op = op;
    o_base_work = work;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fwd))
  else $error("vt_seq_an_head: more than one update to forward from");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_base_op.captured |-> i_base_op.track)
  else $error("vt_seq_an_head: captured update for an op that is not a record");
`endif

endmodule
