// Time-of-day keys of absolute-time streams and of frame 0 of timed starts.
module vt_sched_abs
  import vt_pkg::*;
  import vt_sched_pkg::*;
  import vt_sched_abs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input stime_t i_stime,
    input tod_t i_tod,
    input logic [INC_NS_W-1:0] i_inc_ns,
    input logic [FRAC_W-1:0] i_inc_frac,
    input logic i_slew_active,
    input logic [FRAC_W-1:0] i_slew_frac,
    // Rows of the active bank
    input logic i_cfg_write,
    input logic [TX_SID_W-1:0] i_cfg_stream,
    input abs_cfg_t i_cfg,
    output logic [TX_STREAMS-1:0] o_cfg_absolute,
    output logic [TX_STREAMS-1:0] o_cfg_timed,
    // Stream events
    input logic [TX_STREAMS-1:0] i_running,
    input logic [TX_STREAMS-1:0] i_start,
    input logic [TX_STREAMS-1:0] i_start_absolute,  // MODE and START_AT the start looks at
    input logic [TX_STREAMS-1:0] i_start_timed,
    input logic i_commit,
    input logic i_com_read_valid,
    input logic [TX_SID_W-1:0] i_com_read_stream,
    input logic i_regen,
    input logic [TX_SID_W-1:0] i_regen_stream,
    input logic i_regen_fresh,
    input logic i_regen_placed,  // frame 0 of a timed start is placed
    input logic i_flush,  // SET or STEP pending
    input logic i_jump,  // first cycle on the new base
    // Generator
    input logic i_take,
    input logic [TX_SID_W-1:0] i_take_stream,
    input logic i_gen,
    input logic [TX_SID_W-1:0] i_gen_stream,
    input logic [TX_SID_W-1:0] i_read_stream,
    output tod_t o_read_tkey,
    output logic [TX_STREAMS-1:0] o_absolute,
    output logic [TX_STREAMS-1:0] o_timed,
    output logic [TX_STREAMS-1:0] o_gen_ok,
    output logic [TX_STREAMS-1:0] o_block_none,  // no bound on the next key
    output logic [TX_STREAMS-1:0] o_block_com,  // next key bounded by the last released one
    input logic i_head_valid,
    input stime_t i_head_key,
    output logic [TX_STREAMS-1:0] o_lift,  // the head goes before the stream's load bound
    input logic [TX_STREAMS-1:0] i_blocking,  // streams that held the head at the release
    output logic [TX_STREAMS-1:0] o_follow,  // next key 6,144 bytes after the last released one
    output logic [TX_STREAMS-1:0] o_follow_far,  // next key 24,576 bytes after it
    output logic [TX_STREAMS-1:0] o_done,
    output logic o_placing,  // a key is placed: hold the release
    output logic o_place,
    output logic [TX_SID_W-1:0] o_place_stream,
    output stime_t o_place_key,
    input logic i_last_valid,
    input stime_t i_last_key,
    // Release
    input logic i_rel_valid,
    input logic [TX_SID_W-1:0] i_rel_stream,
    input logic i_rel_absolute,
    input tod_t i_rel_tod_key,
    // Skip count
    input logic [TX_SID_W-1:0] i_skip_sel,
    output logic [SKIP_W-1:0] o_skip_count
);

  localparam int UNITS = 16;
  localparam int FREE_W = $clog2(UNITS + 1);
  localparam stime_t COLUMN = STIME_W'(COL_BYTES);

  // PER-STREAM STATE
  kind_e kind_r[TX_STREAMS];
  kind_e kind_nxt[TX_STREAMS];
  key_state_e state_r[TX_STREAMS];
  key_state_e state_nxt[TX_STREAMS];
  logic [TX_STREAMS-1:0] limited_r;  // the next key is compared with the skip limit
  logic [TX_STREAMS-1:0] limited_nxt;
  logic [TX_STREAMS-1:0] load_r;  // loaded and not yet resolved
  logic [TX_STREAMS-1:0] load_nxt;
  logic [TX_STREAMS-1:0] jump_pending_r;  // regenerated after a SET or STEP, key not yet placed
  logic [TX_STREAMS-1:0] jump_pending_nxt;
  logic [TX_STREAMS-1:0] busy_r;  // an operation is in the pipeline or a search
  logic [TX_STREAMS-1:0] busy_nxt;
  logic [TX_STREAMS-1:0] void_r;  // the operation in flight is out of date
  logic [TX_STREAMS-1:0] void_nxt;
  logic [TX_STREAMS-1:0] taken_r;  // picked for generation
  logic [TX_STREAMS-1:0] taken_nxt;
  logic [TX_STREAMS-1:0] used_r;  // a key was released or skipped since the start
  logic [TX_STREAMS-1:0] used_nxt;
  logic [TX_STREAMS-1:0] cfg_absolute_r;
  logic [TX_STREAMS-1:0] cfg_timed_r;
  logic [TX_STREAMS-1:0] base_com_r;  // the next key follows the committed key
  logic [TX_STREAMS-1:0] base_com_nxt;
  logic flush_r;

  // CONFIGURATION FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_absolute_r <= '0;
      cfg_timed_r    <= '0;
    end else if (i_cfg_write) begin
      cfg_absolute_r[i_cfg_stream] <= i_cfg.absolute;
      cfg_timed_r[i_cfg_stream]    <= i_cfg.start_at;
    end
  end

  assign o_cfg_absolute = cfg_absolute_r;
  assign o_cfg_timed    = cfg_timed_r;

  // COMMITTED KEYS
  // Read for the operation that follows a reload or a skip, a stage ahead of
  // the key pipeline. The refresh no longer reads them, since the reload
  // only marks the stream.
  logic                apply;
  logic [TX_SID_W-1:0] apply_stream;
  tod_t                apply_last;
  tod_t                com_key;
  logic                fetch;
  logic                issue;
  logic [TX_SID_W-1:0] issue_stream;

  wire                 unused_com_read = i_com_read_valid ^ (^i_com_read_stream);

  vt_sched_abs_com u_com (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_rel_write  (i_rel_valid && i_rel_absolute),
      .i_rel_stream (i_rel_stream),
      .i_rel_key    (i_rel_tod_key),
      .i_skip_write (apply),
      .i_skip_stream(apply_stream),
      .i_skip_key   (apply_last),
      .i_read_valid (fetch),
      .i_read_stream(issue_stream),
      .o_key        (com_key)
  );

  // NEXT KEYS
  // The key of each stream's next frame, written by stage 4 alone and kept in
  // two copies: one read at the issue of an operation, the other at the
  // generator's pick, each a cycle before its data is used. Neither read that
  // is used can meet a write of its own stream, because a stream in the key
  // pipeline is neither picked nor issued. A chosen operation that does not
  // issue still reads, and its data is dropped.
  logic                key_we;
  logic [   TOD_W-1:0] key_rdata;
  logic [   TOD_W-1:0] key_gen_rdata;
  logic                s4_valid;
  logic [TX_SID_W-1:0] s4_stream;
  tod_t                s4_key;

  assign key_we = i_rst_n && s4_valid && !void_r[s4_stream];

  vt_ram_1r1w #(
      .WIDTH(TOD_W),
      .DEPTH(TX_STREAMS)
  ) u_key_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (key_we),
      .i_waddr(s4_stream),
      .i_wdata(s4_key),
      .i_re   (fetch),
      .i_raddr(issue_stream),
      .o_rdata(key_rdata)
  );

  vt_ram_1r1w #(
      .WIDTH(TOD_W),
      .DEPTH(TX_STREAMS)
  ) u_key_gen_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (key_we),
      .i_waddr(s4_stream),
      .i_wdata(s4_key),
      .i_re   (i_take),
      .i_raddr(i_take_stream),
      .o_rdata(key_gen_rdata)
  );

  assign o_read_tkey = tod_t'(key_gen_rdata);

  // OPERATION PICK
  // Loads go ahead of ordinary key work, and so does the work of a stream
  // that held the head of the launch queue, which waits for its next key.
  // Work that may start a search waits for a free search unit, counting the
  // operations already on their way to one. The count is registered to keep
  // the search units off the pick's path, so it can miss the operation
  // issued in the cycle before. That operation then finds no free unit and
  // waits in KEY_SKIP to be issued again.
  logic [TX_STREAMS-1:0] want;
  logic [TX_STREAMS-1:0] urgent;
  logic [    FREE_W-1:0] search_free;
  logic [           2:0] limited_count;
  logic                  search_credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_credit_r <= 1'b0;
    end else begin
      search_credit_r <= (search_free > FREE_W'(limited_count));
    end
  end

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      want[s] = i_running[s] && !busy_r[s] && !flush_r &&
          ((state_r[s] == KEY_INIT) || (state_r[s] == KEY_ADVANCE) ||
           (state_r[s] == KEY_CONVERT) || (state_r[s] == KEY_RETRY) ||
           (state_r[s] == KEY_SKIP)) &&
          (search_credit_r || (!limited_r[s] && (state_r[s] != KEY_SKIP)));
      urgent[s] = want[s] && (load_r[s] || i_blocking[s]);
    end
  end

  vt_sched_abs_pick u_pick (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_want        (want),
      .i_urgent      (urgent),
      .o_fetch       (fetch),
      .o_issue       (issue),
      .o_issue_stream(issue_stream)
  );

  // KEY PIPELINE
  logic       [TX_SID_W-1:0] read_stream;
  key_state_e                s4_op;
  tod_t                      s4_limit;
  tod_t                      s4_period;
  kind_e                     s4_kind;
  logic                      s4_stop;
  logic                      s4_skip;

  vt_sched_abs_keys u_keys (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tod          (i_tod),
      .i_cfg_write    (i_cfg_write),
      .i_cfg_stream   (i_cfg_stream),
      .i_cfg          (i_cfg),
      .i_fetch        (fetch),
      .i_issue        (issue),
      .i_issue_stream (issue_stream),
      .o_read_stream  (read_stream),
      .i_read_op      (state_r[read_stream]),
      .i_read_tkey    (base_com_r[read_stream] ? com_key : tod_t'(key_rdata)),
      .i_read_limited (limited_r[read_stream]),
      .i_read_kind    (kind_r[read_stream]),
      .o_limited_count(limited_count),
      .o_valid        (s4_valid),
      .o_stream       (s4_stream),
      .o_op           (s4_op),
      .o_key          (s4_key),
      .o_limit        (s4_limit),
      .o_period       (s4_period),
      .o_kind         (s4_kind),
      .o_stop         (s4_stop),
      .o_skip         (s4_skip)
  );

  // Stage 5 decisions
  logic s5_timed;
  logic s5_stop;
  logic s5_skip;
  logic s5_convert;
  logic search_start;

  always_comb begin
    s5_timed     = s4_valid && (s4_kind == KIND_TIMED);
    s5_stop      = s4_valid && !s5_timed && s4_stop;
    s5_skip      = s4_valid && !s5_timed && !s4_stop && s4_skip;
    s5_convert   = s4_valid && !s5_timed && !s4_stop && !s4_skip && !void_r[s4_stream];
    search_start = s5_skip && (search_free != '0) && !void_r[s4_stream];
  end

  // CONVERTER
  logic                  conv_valid;
  logic                  conv_flag;
  logic   [TX_SID_W-1:0] conv_stream;
  logic                  conv_near;
  stime_t                conv_key;

  wire                   unused_conv_flag = conv_flag;

  vt_sched_tconv u_conv (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (s5_convert),
      .i_row        (s4_stream),
      .i_flag       (1'b0),
      .i_target     (s4_key),
      .i_now        (i_tod),
      .i_stime      (i_stime),
      .i_inc_ns     (i_inc_ns),
      .i_inc_frac   (i_inc_frac),
      .i_slew_active(i_slew_active),
      .i_slew_frac  (i_slew_frac),
      .o_valid      (conv_valid),
      .o_row        (conv_stream),
      .o_flag       (conv_flag),
      .o_near       (conv_near),
      .o_key        (conv_key)
  );

  // PLACEMENT
  logic                  place_valid_r;
  logic   [TX_SID_W-1:0] place_stream_r;
  logic                  place_near_r;
  stime_t                place_column_r;  // one column before the predicted one

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= 1'b0;
    end else begin
      place_valid_r <= conv_valid;
    end
    place_stream_r <= conv_stream;
    place_near_r   <= conv_near;
    place_column_r <= conv_key - COLUMN;
  end

  logic place_clamped;

  assign place_clamped = i_last_valid && key_earlier(place_column_r, i_last_key);

  // A frame whose column is before a frame already released goes right
  // behind it. The release holds in the cycle of the placement while the head
  // is keyed at or before the column, so that the last released key cannot
  // move past the key being placed. A later head leaves the placed key as it
  // is. Holding it as well cut the release to one frame in three cycles
  // after a commit that reloads many streams. The head's key is unknown while
  // the queue is empty, so its valid flag comes first.
  assign o_placing = place_valid_r && place_near_r && i_head_valid && !key_earlier(
      i_head_key, place_column_r
  );

  always_comb begin
    o_place_stream = place_stream_r;
    o_place_key = place_clamped ? i_last_key : place_column_r;
    o_place = place_valid_r && place_near_r && !void_r[place_stream_r] &&
        ((state_r[place_stream_r] == KEY_CONVERT) || (state_r[place_stream_r] == KEY_RETRY));
  end

  // SKIP SEARCH
  logic                search_valid;
  logic [TX_SID_W-1:0] search_stream;
  tod_t                search_last;
  logic [  SKIP_W-1:0] search_count;
  logic                search_ack;

  vt_sched_abs_search #(
      .UNITS(UNITS)
  ) u_search (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (search_start),
      .i_stream(s4_stream),
      .i_first (s4_key),
      .i_period(s4_period),
      .i_limit (s4_limit),
      .o_free  (search_free),
      .o_valid (search_valid),
      .o_stream(search_stream),
      .o_last  (search_last),
      .o_count (search_count),
      .i_ack   (search_ack)
  );

  // SKIP COUNT
  logic apply_done;

  vt_sched_abs_count u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_void      (void_r),
      .i_valid     (search_valid),
      .i_stream    (search_stream),
      .i_last      (search_last),
      .i_count     (search_count),
      .o_ack       (search_ack),
      .o_done      (apply_done),
      .o_apply     (apply),
      .o_stream    (apply_stream),
      .o_last      (apply_last),
      .i_skip_sel  (i_skip_sel),
      .o_skip_count(o_skip_count)
  );

  // STATE UPDATE
  // Operation results first, then generator and scan events, then commands,
  // commits and SET or STEP, which win in that order.
  logic [  TX_SID_W-1:0] scan_r;
  logic                  scan_even_r;

  // An event that rewrites a stream's state also voids the operation issued
  // in the same cycle, which would otherwise read the new state at stage 0 and
  // overwrite a reload that follows it.
  logic [TX_STREAMS-1:0] in_flight;
  assign in_flight = busy_r | (issue ? (TX_STREAMS'(1) << issue_stream) : '0);

  always_comb begin
    kind_nxt         = kind_r;
    state_nxt        = state_r;
    limited_nxt      = limited_r;
    load_nxt         = load_r;
    jump_pending_nxt = jump_pending_r;
    busy_nxt         = busy_r;
    void_nxt         = void_r;
    taken_nxt        = taken_r;
    used_nxt         = used_r;
    base_com_nxt     = base_com_r;

    if (issue) begin
      busy_nxt[issue_stream] = 1'b1;
      void_nxt[issue_stream] = 1'b0;
    end

    // Stage 4 writes the new key, stage 5 decides
    if (s4_valid && !void_r[s4_stream]) begin
      base_com_nxt[s4_stream] = 1'b0;
    end
    if (s4_valid && !search_start && !s5_convert) begin
      busy_nxt[s4_stream] = 1'b0;
    end
    if (s4_valid && !void_r[s4_stream]) begin
      if (s5_timed) begin
        state_nxt[s4_stream] = KEY_LOADED;
        load_nxt[s4_stream]  = 1'b0;
      end else if (s5_stop) begin
        state_nxt[s4_stream] = KEY_DONE;
        load_nxt[s4_stream]  = 1'b0;
      end else if (s5_skip) begin
        state_nxt[s4_stream] = KEY_SKIP;
      end else begin
        state_nxt[s4_stream]   = (s4_op == KEY_RETRY) ? KEY_RETRY : KEY_CONVERT;
        limited_nxt[s4_stream] = 1'b0;
        load_nxt[s4_stream]    = 1'b0;
      end
      if (s5_stop) begin
        jump_pending_nxt[s4_stream] = 1'b0;
      end
    end

    if (place_valid_r) begin
      busy_nxt[place_stream_r] = 1'b0;
      if (!void_r[place_stream_r] &&
          ((state_r[place_stream_r] == KEY_CONVERT) || (state_r[place_stream_r] == KEY_RETRY))) begin
        state_nxt[place_stream_r]        = place_near_r ? KEY_READY : KEY_FAR;
        jump_pending_nxt[place_stream_r] = 1'b0;
      end
    end

    // The first index that is not skipped follows the last skipped one.
    if (apply) begin
      base_com_nxt[apply_stream] = 1'b1;
      state_nxt[apply_stream]   = KEY_ADVANCE;
      limited_nxt[apply_stream] = 1'b0;
      used_nxt[apply_stream]    = 1'b1;
    end
    if (apply_done) begin
      busy_nxt[apply_stream] = 1'b0;
    end

    // Far keys are tried again every 512 cycles, which leaves the pick free
    // for half of the cycles at least.
    if (scan_even_r && (state_r[scan_r] == KEY_FAR) && !busy_r[scan_r]) begin
      state_nxt[scan_r] = KEY_RETRY;
    end

    if (i_take) begin
      taken_nxt[i_take_stream] = 1'b1;
    end
    if (i_gen) begin
      taken_nxt[i_gen_stream] = 1'b0;
      if (kind_r[i_gen_stream] == KIND_ABSOLUTE) begin
        state_nxt[i_gen_stream] = KEY_ADVANCE;
      end
    end

    if (i_rel_valid && i_rel_absolute) begin
      used_nxt[i_rel_stream] = 1'b1;
    end

    if (i_regen) begin
      if (kind_r[i_regen_stream] == KIND_ABSOLUTE) begin
        if (used_r[i_regen_stream]) begin
          base_com_nxt[i_regen_stream] = 1'b1;
          state_nxt[i_regen_stream] = KEY_ADVANCE;
        end else begin
          state_nxt[i_regen_stream] = KEY_INIT;
        end
        limited_nxt[i_regen_stream] = 1'b1;
        load_nxt[i_regen_stream]    = 1'b1;
      end else if (kind_r[i_regen_stream] == KIND_TIMED) begin
        // A placed frame 0 keeps the START it was placed for.
        state_nxt[i_regen_stream] = (i_regen_fresh && !i_regen_placed) ? KEY_INIT : KEY_LOADED;
      end
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_start[s]) begin
        if (i_start_absolute[s]) begin
          kind_nxt[s] = KIND_ABSOLUTE;
        end else if (i_start_timed[s]) begin
          kind_nxt[s] = KIND_TIMED;
        end else begin
          kind_nxt[s] = KIND_NONE;
        end
        state_nxt[s]        = (i_start_absolute[s] || i_start_timed[s]) ? KEY_INIT : KEY_IDLE;
        limited_nxt[s]      = 1'b1;
        load_nxt[s]         = i_start_absolute[s] || i_start_timed[s];
        jump_pending_nxt[s] = 1'b0;
        void_nxt[s]         = in_flight[s];
        taken_nxt[s]        = 1'b0;
        used_nxt[s]         = 1'b0;
        base_com_nxt[s]     = 1'b0;
      end
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_commit && (kind_r[s] != KIND_NONE)) begin
        state_nxt[s] = KEY_WAIT;
        void_nxt[s]  = in_flight[s];
        taken_nxt[s] = 1'b0;
      end
      if ((i_flush || i_jump) && (kind_r[s] == KIND_ABSOLUTE)) begin
        state_nxt[s] = KEY_WAIT;
        void_nxt[s]  = in_flight[s];
        taken_nxt[s] = 1'b0;
        if (i_jump && i_running[s]) begin
          jump_pending_nxt[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < TX_STREAMS; s++) begin
        kind_r[s]  <= KIND_NONE;
        state_r[s] <= KEY_IDLE;
      end
      limited_r      <= '0;
      load_r         <= '0;
      jump_pending_r <= '0;
      busy_r         <= '0;
      void_r         <= '0;
      taken_r        <= '0;
      used_r         <= '0;
      base_com_r     <= '0;
      scan_r         <= '0;
      scan_even_r    <= 1'b0;
      flush_r        <= 1'b0;
    end else begin
      kind_r         <= kind_nxt;
      state_r        <= state_nxt;
      limited_r      <= limited_nxt;
      load_r         <= load_nxt;
      jump_pending_r <= jump_pending_nxt;
      busy_r         <= busy_nxt;
      void_r         <= void_nxt;
      taken_r        <= taken_nxt;
      used_r         <= used_nxt;
      base_com_r     <= base_com_nxt;
      scan_even_r    <= !scan_even_r;
      if (scan_even_r) begin
        scan_r <= scan_r + 1'b1;
      end
      flush_r <= i_flush;
    end
  end


  // BOUNDS FOR THE RELEASE
  logic [TX_STREAMS-1:0] bound_clear;
  logic [TX_STREAMS-1:0] live_near;
  logic [TX_STREAMS-1:0] live_far;
  logic                  absolute_issue;

  // Only absolute-time loads take an epoch tag. A timed start is issued with
  // its limit flag set too, but its frame 0 is placed by the table sweep and
  // never clears the tag, which would let the release pass that frame.
  assign absolute_issue = (kind_r[issue_stream] == KIND_ABSOLUTE);

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      bound_clear[s] = i_start[s] || i_commit || i_flush || i_jump;
      live_near[s] = (kind_r[s] == KIND_ABSOLUTE) && ((state_r[s] == KEY_WAIT) ||
          (limited_r[s] && !busy_r[s] && (state_r[s] == KEY_ADVANCE)));
      live_far[s] = (kind_r[s] == KIND_ABSOLUTE) && limited_r[s] && !busy_r[s] &&
          ((state_r[s] == KEY_INIT) || (state_r[s] == KEY_SKIP));
    end
  end

  vt_sched_abs_bound u_bound (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stime        (i_stime),
      .i_head_key     (i_head_key),
      .i_clear        (bound_clear),
      .i_live_near    (live_near),
      .i_live_far     (live_far),
      .i_issue        (issue && limited_r[issue_stream] && absolute_issue),
      .i_issue_stream (issue_stream),
      .i_issue_far    ((state_r[issue_stream] == KEY_INIT) || (state_r[issue_stream] == KEY_SKIP)),
      .i_search_start (search_start),
      .i_search_stream(s4_stream),
      .i_stop         (s4_valid && s5_stop),
      .i_stop_stream  (s4_stream),
      .i_placed       (place_valid_r),
      .i_placed_stream(place_stream_r),
      .o_lift         (o_lift),
      .i_cfg_write    (i_cfg_write),
      .i_cfg_stream   (i_cfg_stream),
      .i_cfg_long     ((i_cfg.period.sec != '0) || (i_cfg.period.ns >= NS_W'(512))),
      .i_cfg_longer   ((i_cfg.period.sec != '0) || (i_cfg.period.ns >= NS_W'(4096))),
      .i_place        (o_place),
      .i_place_clamped(place_clamped),
      .i_gen          (i_gen && (kind_r[i_gen_stream] == KIND_ABSOLUTE)),
      .i_gen_stream   (i_gen_stream),
      .i_apply        (apply),
      .i_apply_stream (apply_stream),
      .i_regen        (i_regen),
      .i_regen_stream (i_regen_stream),
      .o_follow       (o_follow),
      .o_follow_far   (o_follow_far)
  );

  // OUTPUTS
  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      o_absolute[s] = (kind_r[s] == KIND_ABSOLUTE);
      o_timed[s] = (kind_r[s] == KIND_TIMED);
      // While its next key is being worked out, a stream bounds it by its last
      // released key, except after a SET or STEP, when the keys may have
      // moved anywhere. A far key needs no bound.
      o_block_none[s] = (kind_r[s] == KIND_ABSOLUTE) &&
          ((state_r[s] == KEY_FAR) || (state_r[s] == KEY_RETRY) || (state_r[s] == KEY_DONE) ||
           (state_r[s] == KEY_IDLE) || flush_r || jump_pending_r[s]);
      o_block_com[s] = (kind_r[s] == KIND_ABSOLUTE) && !o_block_none[s] &&
          (state_r[s] != KEY_READY);
      o_done[s] = (kind_r[s] == KIND_ABSOLUTE) && (state_r[s] == KEY_DONE);
      case (kind_r[s])
        KIND_ABSOLUTE: o_gen_ok[s] = (state_r[s] == KEY_READY) && !taken_r[s];
        KIND_TIMED:    o_gen_ok[s] = (state_r[s] == KEY_LOADED);
        default:       o_gen_ok[s] = 1'b1;
      endcase
    end
  end



  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !busy_r[issue_stream])
  else $error("vt_sched_abs: operation on a busy stream");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      issue
  ) && !void_r[read_stream] |-> (state_r[read_stream] != KEY_WAIT) &&
      (state_r[read_stream] != KEY_IDLE))
  else $error("vt_sched_abs: live operation on a stream that waits for its reload");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_done |-> busy_r[apply_stream])
  else $error("vt_sched_abs: search result for an idle stream");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && key_we |-> (issue_stream != s4_stream))
  else $error("vt_sched_abs: next key read while it is written");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && key_we |-> (i_take_stream != s4_stream))
  else $error("vt_sched_abs: next key picked while it is written");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_take
  ) |-> (i_read_stream == $past(
      i_take_stream
  )))
  else $error("vt_sched_abs: next key read for a stream other than the one picked");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && (kind_r[i_take_stream] == KIND_ABSOLUTE) |-> (state_r[i_take_stream] == KEY_READY))
  else $error("vt_sched_abs: absolute-time stream picked without a key");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lift & ~o_absolute) == '0)
  else $error("vt_sched_abs: load bound lifted for a stream not on absolute-time keys");
`endif

endmodule
