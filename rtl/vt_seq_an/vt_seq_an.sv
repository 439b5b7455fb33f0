// Sequence analyzer: per-stream classification with forwarding.
module vt_seq_an
  import vt_pkg::*;
  import vt_an_pkg::*;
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

  // CONSTANTS
  localparam int STREAM_W = AN_STREAM_W;
  localparam int WINDOW_W = 64;
  localparam int FILL_W = 7;
  localparam int COUNT_W = 48;
  localparam int PIECE_W = COUNT_W / 3;
  localparam int SEQ_LOW_W = 8;  // bits of s - X formed a stage early
  localparam int COUNT_N = 5;
  localparam int EPOCH_W = AN_EPOCH_W;
  localparam int WORD_W = AN_WORD_W;
  localparam int SHIFT_W = 6;

  // Stages. The op in stage 0 reads the state RAM, the op in stage WB writes
  // it. Each field group is updated in its own stage, so that every loop from
  // one record of a stream to the next is a single stage. The counters are
  // split in three pieces to keep each carry chain short. Stage 2 forms
  // d = s - X and stage 3 sets the new X, so that the loop on X runs through
  // the difference alone.
  localparam int WB = AN_WB;
  localparam int ST_DIFF = 2;
  localparam int ST_WINDOW = 3;  // also the new expected sequence
  localparam int ST_LOW = 4;
  localparam int ST_MID = 5;
  localparam int ST_TOP = 6;
  localparam int ST_VERDICT = 4;
  localparam int GROUPS = ST_TOP - ST_WINDOW + 1;

  // Counter index
  localparam int C_IN_ORDER = 0;
  localparam int C_LOST = 1;
  localparam int C_REORDERED = 2;
  localparam int C_DUPLICATE = 3;
  localparam int C_LATE = 4;

  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(WINDOW_W);
  localparam logic [FILL_W:0] FILL_LIMIT = (FILL_W + 1)'(WINDOW_W);
  localparam logic [SIG_SID_W-1:0] STREAM_LIMIT = SIG_SID_W'(RX_STREAMS);
  localparam logic [2:0] COUNT_LIMIT = 3'(COUNT_N);

  // TYPES
  typedef logic [COUNT_N-1:0][PIECE_W-1:0] piece_set_t;
  typedef logic [COUNT_N-1:0][COUNT_W-1:0] count_set_t;

  typedef struct packed {
    logic [SEQ_W-1:0]    expected;
    logic [WINDOW_W-1:0] window;
    logic [FILL_W-1:0]   fill;
    piece_set_t          count_top;
    piece_set_t          count_mid;
    piece_set_t          count_low;
  } seq_state_t;

  typedef struct packed {
    logic                 rec;           // record of any kind, gives a verdict
    logic                 track;         // tracked record, updates the state
    logic                 read;          // host read
    logic [SIG_SID_W-1:0] stream;
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     seq_next;
    logic [WORD_W-1:0]    word;
    logic [EPOCH_W-1:0]   state_epoch;
    logic [EPOCH_W-1:0]   count_epoch;
    logic                 state_valid;
    logic                 count_valid;
    logic [SEQ_W-1:0]     first_seq;
    logic [WB:1]          fwd;           // distance to the youngest older update of the stream
    logic                 fwd_count;     // that update is in the same counter epoch
    logic                 next_keep;     // the update just ahead is of the stream and epoch
    logic                 next_clear;    // the same, with a counter clear in between
    logic                 captured;
    an_snap_t             snap;
    logic [SEQ_W-1:0]     diff;
    logic [SEQ_W-1:0]     expected_old;
    // Low bits of s - X, formed a stage early against the own row, and
    // against the update one stage ahead for both of its outcomes
    logic                 own_borrow;
    logic [SEQ_LOW_W-1:0] own_low;
    logic                 adv_borrow;
    logic [SEQ_LOW_W-1:0] adv_low;
    logic                 keep_borrow;
    logic [SEQ_LOW_W-1:0] keep_low;
    seq_class_e           cls;
    logic [SEQ_W-1:0]     lost_added;
    count_set_t           delta;
    logic [COUNT_N-1:0]   carry_low;
    logic [COUNT_N-1:0]   carry_mid;
  } seq_op_t;

  localparam int STATE_W = $bits(seq_state_t);

  // Counter clears keep X and W and restart the fill count and the counters.
  function automatic seq_state_t count_mask(input seq_state_t state, input logic keep);
    seq_state_t result;
    result = state;
    if (!keep) begin
      result.fill = '0;
      result.count_top = '0;
      result.count_mid = '0;
      result.count_low = '0;
    end
    return result;
  endfunction

  // Fields updated in stage ST_WINDOW + group, besides X
  function automatic seq_state_t group_mask(input int group);
    seq_state_t mask;
    mask = '0;
    case (group)
      0: begin
        mask.window = '1;
        mask.fill   = '1;
      end
      1: mask.count_low = '1;
      2: mask.count_mid = '1;
      default: mask.count_top = '1;
    endcase
    return mask;
  endfunction

  // X after an op in stage 3
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SEQ_W-1:0] expected_after(input seq_op_t op);
    // verilator lint_on UNUSEDSIGNAL
    return (op.track && !op.diff[SEQ_W-1]) ? op.seq_next : op.expected_old;
  endfunction

  function automatic seq_state_t merge(input seq_state_t base, input seq_state_t source,
                                       input seq_state_t mask);
    return (base & ~mask) | (source & mask);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The upper word bit selects the unit and is checked before the read.
  function automatic logic [31:0] word_select(input seq_state_t state,
                                              input logic [WORD_W-1:0] word);
    // verilator lint_on UNUSEDSIGNAL
    logic [31:0] value;
    logic [2:0] index;
    logic [COUNT_W-1:0] count;
    index = word[3:1] - 3'd2;
    if (index >= COUNT_LIMIT) begin
      index = '0;
    end
    count = {state.count_top[index], state.count_mid[index], state.count_low[index]};
    case (word[3:0])
      4'd0: value = state.expected;
      4'd1: value = state.window[31:0];
      4'd2: value = state.window[63:32];
      4'd3: value = 32'(state.fill);
      4'd14, 4'd15: value = '0;
      default: value = word[0] ? 32'(count[COUNT_W-1:32]) : count[31:0];
    endcase
    return value;
  endfunction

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
  typedef struct packed {
    logic                 rec;
    logic                 track;
    logic                 read;
    logic [SIG_SID_W-1:0] stream;
    logic [STREAM_W-1:0]  index;      // RAM row of the record or the read
    logic [SEQ_W-1:0]     seq;
    logic [WORD_W-1:0]    word;
    logic [SEQ_W-1:0]     first_seq;
    seq_class_e           cls;
  } seq_entry_t;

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

  // STAGE 0: ACCEPT, MATCH, RAM READ
  // A record in the cycle of a snapshot written with a clear is taken after
  // the clear too, so that the snapshot and the clear cut at one point and
  // the record is counted once.
  logic cut_state;
  logic cut_count;
  logic [EPOCH_W-1:0] entry_state_epoch;
  logic [EPOCH_W-1:0] entry_count_epoch;

  assign cut_state = snapshot_r && state_clear_r;
  assign cut_count = snapshot_r && cnt_clear_r;
  assign entry_state_epoch = state_epoch + EPOCH_W'(cut_state);
  assign entry_count_epoch = count_epoch + EPOCH_W'(cut_count);

  logic [WB:1] fwd;
  logic fwd_count;

  // Reads take the snapshot, never an update in flight.
  vt_an_forward #(
      .WB(WB)
  ) u_forward (
      .i_enable     (entry_r.track),
      .i_stream     (entry_r.index),
      .i_state_epoch(entry_state_epoch),
      .i_count_epoch(entry_count_epoch),
      .i_stage      (stage_tag),
      .o_fwd        (fwd),
      .o_fwd_count  (fwd_count)
  );

  always_comb begin
    seq_op_t op;

    op = '0;
    op.rec = entry_r.rec;
    op.track = entry_r.track;
    op.read = entry_r.read;
    op.stream = entry_r.stream;
    op.seq = entry_r.seq;
    op.word = entry_r.word;
    op.state_epoch = entry_state_epoch;
    op.count_epoch = entry_count_epoch;
    // A host read takes the valid flags of the snapshot in stage 1, so only
    // the record's stream is looked up here.
    op.state_valid = state_valid[entry_r.index];
    op.count_valid = count_valid[entry_r.index];
    op.state_valid = op.state_valid && !cut_state;
    op.count_valid = (op.count_valid || cut_state) && !cut_count;
    op.first_seq = entry_r.first_seq;
    op.fwd = fwd;
    op.fwd_count = fwd_count;
    op.captured = fwd[WB];
    op.cls = entry_r.cls;
    op_nxt[0] = op;

    // The update leaving WB this cycle is not in the RAM read data.
    work_nxt[0] = count_mask(work_r[WB], op.fwd_count);
  end

  seq_state_t base[ST_DIFF:WB-1];  // state of each stage after forwarding
  logic [SEQ_LOW_W-1:0] diff_expected_low;  // low bits of X before the op in stage 2

  // STAGE 1: BASE STATE
  // A host read takes the stream's saved row once it is copied, and the live
  // row before that, with the valid flags of the snapshot.
  always_comb begin
    seq_op_t op;
    seq_state_t ram_state;
    seq_state_t work;
    logic state_valid_base;
    logic count_valid_base;

    op = op_r[1];
    ram_state = seq_state_t'((op.read && read_copied) ? snap_rdata : ram_rdata);
    state_valid_base = op.read ? read_state_valid : op.state_valid;
    count_valid_base = op.read ? read_count_valid : op.count_valid;

    if (op.captured) begin
      work = work_r[1];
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
          work = merge(work, count_mask(work_r[older], op.fwd_count), group_mask(group));
        end
      end
    end

    // X of an older update is final once it has passed stage 3, and the one
    // in stage 3 is formed here from its own fields.
    if (op.fwd[ST_WINDOW-1]) begin
      work.expected = expected_after(op_r[ST_WINDOW]);
    end
    for (int older = ST_WINDOW + 1; older <= WB; older++) begin
      if (op.fwd[older-1]) begin
        work.expected = work_r[older].expected;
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
        {1'b0, op_r[ST_DIFF].seq_next[SEQ_LOW_W-1:0]};
    {op.keep_borrow, op.keep_low} = {1'b0, op.seq[SEQ_LOW_W-1:0]} - {1'b0, diff_expected_low};
    op_nxt[1] = op;
    work_nxt[1] = work;
  end

  // FORWARDING IN LATER STAGES
  // From stage 2 on, a group can only still be missing from the update just
  // ahead of its own stage, so each group has a single source per stage. The
  // select of the group that is updated in the stage is decoded a cycle
  // early, because it drives many loads ahead of the carry chains.
  for (genvar stage = ST_DIFF; stage < WB; stage++) begin : g_forward
    always_comb begin
      seq_state_t work;

      work = work_r[stage];
      for (int group = 0; group < GROUPS; group++) begin
        if (ST_WINDOW + group == stage) begin
          if (op_r[stage].next_keep) begin
            work = merge(work, work_r[stage+1], group_mask(group));
          end
          if (op_r[stage].next_clear) begin
            work = merge(work, count_mask(work_r[stage+1], 1'b0), group_mask(group));
          end
        end else if (ST_WINDOW + group > stage) begin
          if (op_r[stage].fwd[ST_WINDOW+group+1-stage]) begin
            work = merge(work, count_mask(work_r[ST_WINDOW+group+1], op_r[stage].fwd_count),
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

    op = op_r[ST_DIFF];
    ahead = op_r[ST_DIFF+1];
    work = base[ST_DIFF];

    own_high = op.seq[SEQ_W-1:SEQ_LOW_W] - work_r[ST_DIFF].expected[SEQ_W-1:SEQ_LOW_W] -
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
    op.expected_old   = op.fwd[1] ? expected_after(ahead) : work_r[ST_DIFF].expected;
    diff_expected_low = op.expected_old[SEQ_LOW_W-1:0];

    op_nxt[ST_DIFF]   = op;
    work_nxt[ST_DIFF] = work;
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

    op = op_r[ST_WINDOW];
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

    op_nxt[ST_WINDOW]   = op;
    work_nxt[ST_WINDOW] = work;
  end

  // STAGE 4: COUNTERS, LOW PIECE
  always_comb begin
    seq_op_t op;
    seq_state_t work;

    op   = op_r[ST_LOW];
    work = base[ST_LOW];
    for (int c = 0; c < COUNT_N; c++) begin
      {op.carry_low[c], work.count_low[c]} = {1'b0, work.count_low[c]} +
          {1'b0, op.delta[c][PIECE_W-1:0]};
    end

    op_nxt[ST_LOW]   = op;
    work_nxt[ST_LOW] = work;
  end

  // STAGE 5: COUNTERS, MIDDLE PIECE
  always_comb begin
    seq_op_t op;
    seq_state_t work;

    op   = op_r[ST_MID];
    work = base[ST_MID];
    for (int c = 0; c < COUNT_N; c++) begin
      {op.carry_mid[c], work.count_mid[c]} = {1'b0, work.count_mid[c]} +
          {1'b0, op.delta[c][2*PIECE_W-1:PIECE_W]} + (PIECE_W + 1)'(op.carry_low[c]);
    end

    op_nxt[ST_MID]   = op;
    work_nxt[ST_MID] = work;
  end

  // STAGE 6: COUNTERS, TOP PIECE
  always_comb begin
    seq_op_t op;
    seq_state_t work;

    op   = op_r[ST_TOP];
    work = base[ST_TOP];
    for (int c = 0; c < COUNT_N; c++) begin
      work.count_top[c] = work.count_top[c] + op.delta[c][COUNT_W-1:2*PIECE_W] +
          PIECE_W'(op.carry_mid[c]);
    end

    op_nxt[ST_TOP]   = op;
    work_nxt[ST_TOP] = work;
  end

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
