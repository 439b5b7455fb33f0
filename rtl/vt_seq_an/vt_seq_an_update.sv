// Stages 2 to 6 of the sequence analyzer: difference, window, class and counters.
module vt_seq_an_update
  import vt_pkg::*;
  import vt_an_pkg::*;
  import vt_seq_an_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  seq_op_t    [ WB-1:ST_DIFF] i_op,
    input  seq_state_t [   WB:ST_DIFF] i_work,
    output seq_op_t    [ WB-1:ST_DIFF] o_op,
    output seq_state_t [ WB-1:ST_DIFF] o_work,
    output logic       [SEQ_LOW_W-1:0] o_expected_low  // low bits of X before the op in stage 2
);

  seq_state_t base[ST_DIFF:WB-1];  // state of each stage after forwarding

  // FORWARDING IN LATER STAGES
  // From stage 2 on, a group can only still be missing from the update just
  // ahead of its own stage, so each group has a single source per stage. The
  // select of the group that is updated in the stage is decoded a cycle
  // early, because it drives many loads ahead of the carry chains.
  for (genvar stage = ST_DIFF; stage < WB; stage++) begin : g_forward
    always_comb begin
      seq_state_t work;

      work = i_work[stage];
      for (int group = 0; group < GROUPS; group++) begin
        if (ST_WINDOW + group == stage) begin
          if (i_op[stage].next_keep) begin
            work = merge(work, i_work[stage+1], group_mask(group));
          end
          if (i_op[stage].next_clear) begin
            work = merge(work, count_mask(i_work[stage+1], 1'b0), group_mask(group));
          end
        end else if (ST_WINDOW + group > stage) begin
          if (i_op[stage].fwd[ST_WINDOW+group+1-stage]) begin
            work = merge(work, count_mask(i_work[ST_WINDOW+group+1], i_op[stage].fwd_count),
                         group_mask(group));
          end
        end
      end
      base[stage] = work;
    end
  end

  // STAGE 2: DIFFERENCE TO THE EXPECTED SEQUENCE
  always_comb begin
    seq_op_t op;
    // verilator lint_off UNUSEDSIGNAL
    seq_op_t ahead;  // only its sequence fields are read
    // verilator lint_on UNUSEDSIGNAL
    seq_state_t work;
    logic [SEQ_W-1:SEQ_LOW_W] own_high;
    logic [SEQ_W-1:SEQ_LOW_W] adv_high;
    logic [SEQ_W-1:SEQ_LOW_W] keep_high;

    op = i_op[ST_DIFF];
    ahead = i_op[ST_DIFF+1];
    work = base[ST_DIFF];

    own_high = op.seq[SEQ_W-1:SEQ_LOW_W] - i_work[ST_DIFF].expected[SEQ_W-1:SEQ_LOW_W] -
        (SEQ_W - SEQ_LOW_W)'(op.own_borrow);
    adv_high = op.seq[SEQ_W-1:SEQ_LOW_W] - ahead.seq_next[SEQ_W-1:SEQ_LOW_W] -
        (SEQ_W - SEQ_LOW_W)'(op.adv_borrow);
    keep_high = op.seq[SEQ_W-1:SEQ_LOW_W] - ahead.expected_old[SEQ_W-1:SEQ_LOW_W] -
        (SEQ_W - SEQ_LOW_W)'(op.keep_borrow);

    if (!op.fwd[1]) begin
      op.diff = {own_high, op.own_low};
    end else if (!ahead.diff[SEQ_W-1]) begin
      op.diff = {adv_high, op.adv_low};
    end else begin
      op.diff = {keep_high, op.keep_low};
    end
    op.expected_old = op.fwd[1] ? expected_after(ahead) : i_work[ST_DIFF].expected;
    o_expected_low  = op.expected_old[SEQ_LOW_W-1:0];

    o_op[ST_DIFF]   = op;
    o_work[ST_DIFF] = work;
  end

  // STAGE 3: EXPECTED SEQUENCE, WINDOW, FILL AND CLASS
  always_comb begin
    seq_op_t op;
    seq_state_t work;
    logic [WINDOW_W-1:0] window_old;
    logic [FILL_W-1:0] fill_old;
    // verilator lint_off UNUSEDSIGNAL
    logic [WINDOW_W-1:0] shifted;  // the top bit leaves the window
    // verilator lint_on UNUSEDSIGNAL
    logic [FILL_W:0] fill_sum;
    logic [SHIFT_W-1:0] offset;
    logic ahead;
    logic far_ahead;
    logic in_window;
    logic seen;

    op = i_op[ST_WINDOW];
    work = base[ST_WINDOW];
    work.expected = expected_after(op);
    window_old = work.window;
    fill_old = work.fill;

    // Shift by d, then by one more, so that d + 1 never needs an adder.
    ahead = !op.diff[SEQ_W-1];
    far_ahead = ahead && (|op.diff[SEQ_W-2:SHIFT_W]);
    in_window = &op.diff[SEQ_W-1:SHIFT_W];
    offset = ~op.diff[SHIFT_W-1:0];
    seen = window_old[offset];
    shifted = window_old << op.diff[SHIFT_W-1:0];
    fill_sum = {1'b0, fill_old} + (FILL_W + 1)'(op.diff[SHIFT_W-1:0]) + 1'b1;

    op.lost_added = '0;
    op.delta = '0;
    work.window = window_old;
    work.fill = fill_old;

    if (op.track) begin
      if (ahead) begin
        op.cls = SEQ_IN_ORDER;
        op.lost_added = op.diff;
        op.delta[C_IN_ORDER] = COUNT_W'(1);
        op.delta[C_LOST] = COUNT_W'(op.diff);
        work.window = far_ahead ? WINDOW_W'(1) : {shifted[WINDOW_W-2:0], 1'b1};
        work.fill = (far_ahead || fill_sum >= FILL_LIMIT) ? FILL_FULL : fill_sum[FILL_W-1:0];
      end else if (in_window && seen) begin
        op.cls = SEQ_DUPLICATE;
        op.delta[C_DUPLICATE] = COUNT_W'(1);
      end else if (in_window && (FILL_W'(offset) < fill_old)) begin
        op.cls = SEQ_REORDERED;
        op.delta[C_REORDERED] = COUNT_W'(1);
        op.delta[C_LOST] = '1;
        work.window[offset] = 1'b1;
      end else begin
        op.cls = SEQ_LATE;
        op.delta[C_LATE] = COUNT_W'(1);
        if (in_window) begin
          work.window[offset] = 1'b1;
        end
      end
    end

    o_op[ST_WINDOW]   = op;
    o_work[ST_WINDOW] = work;
  end

  // STAGE 4: COUNTERS, LOW PIECE
  always_comb begin
    seq_op_t op;
    seq_state_t work;

    op   = i_op[ST_LOW];
    work = base[ST_LOW];
    for (int c = 0; c < COUNT_N; c++) begin
      {op.carry_low[c], work.count_low[c]} = {1'b0, work.count_low[c]} +
          {1'b0, op.delta[c][PIECE_W-1:0]};
    end

    o_op[ST_LOW]   = op;
    o_work[ST_LOW] = work;
  end

  // STAGE 5: COUNTERS, MIDDLE PIECE
  always_comb begin
    seq_op_t op;
    seq_state_t work;

    op   = i_op[ST_MID];
    work = base[ST_MID];
    for (int c = 0; c < COUNT_N; c++) begin
      {op.carry_mid[c], work.count_mid[c]} = {1'b0, work.count_mid[c]} +
          {1'b0, op.delta[c][2*PIECE_W-1:PIECE_W]} + (PIECE_W + 1)'(op.carry_low[c]);
    end

    o_op[ST_MID]   = op;
    o_work[ST_MID] = work;
  end

  // STAGE 6: COUNTERS, TOP PIECE
  always_comb begin
    seq_op_t op;
    seq_state_t work;

    op   = i_op[ST_TOP];
    work = base[ST_TOP];
    for (int c = 0; c < COUNT_N; c++) begin
      work.count_top[c] = work.count_top[c] + op.delta[c][COUNT_W-1:2*PIECE_W] +
          PIECE_W'(op.carry_mid[c]);
    end

    o_op[ST_TOP]   = op;
    o_work[ST_TOP] = work;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op[ST_WINDOW].track |-> (o_op[ST_WINDOW].cls inside {
      SEQ_IN_ORDER, SEQ_DUPLICATE, SEQ_REORDERED, SEQ_LATE}))
  else $error("vt_seq_an_update: tracked record without a class");
`endif

endmodule
