// Timed start and stop, and the wait of a SET or STEP on gated frames.
module vt_sched_timed
  import vt_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int VISIT_LAT = 10  // cycles from a table grant to the result of its visit
) (
    input logic i_clk,
    input logic i_rst_n,
    input stime_t i_stime,
    input tod_t i_tod,
    input logic [INC_NS_W-1:0] i_inc_ns,
    input logic [FRAC_W-1:0] i_inc_frac,
    input logic i_slew_active,
    input logic [FRAC_W-1:0] i_slew_frac,
    // Table rows read by the sweep
    input logic i_rsp_valid,
    input logic [TX_SID_W-1:0] i_rsp_row,
    input logic [TBL_ROW_W-1:0] i_rsp_data,
    // Stream state and commands
    input logic [TX_STREAMS-1:0] i_running,
    input logic [TX_STREAMS-1:0] i_stale,
    input stime_t i_gen_key[TX_STREAMS],
    input logic [TX_STREAMS-1:0] i_start,
    input logic [TX_STREAMS-1:0] i_stop,
    input logic i_hold,
    input logic i_commit,
    input logic [TX_STREAMS-1:0] i_park,  // a start parks the stream
    input logic [TX_STREAMS-1:0] i_absolute,  // running on absolute keys
    input logic [TX_STREAMS-1:0] i_placed,  // frame 0 placed and not yet released
    // SET and STEP
    input logic i_jump_wait,  // a SET or STEP waits
    input logic i_jump,  // a SET or STEP moved the time of day
    input logic i_rel_gated,  // a gated frame is released
    input logic i_gate_launch,  // a gated frame started
    output logic o_jump_go,
    output logic [GATE_NUM_W-1:0] o_gate_free,
    output logic o_repark,
    output logic [TX_SID_W-1:0] o_repark_stream,
    output logic o_release_hold,
    output logic o_hold_hit,  // a stop or a repark due, before the hold
    // Launch queue head
    input logic i_head_valid,
    input stime_t i_head_key,
    input logic [TX_SID_W-1:0] i_head_stream,
    input logic i_next_valid,
    input logic [TX_SID_W-1:0] i_next_stream,  // head after a release in this cycle
    output logic [TX_STREAMS-1:0] o_parked,
    output logic o_place,
    output logic [TX_SID_W-1:0] o_place_stream,
    output stime_t o_place_key,
    output logic o_stop,
    output logic [TX_SID_W-1:0] o_stop_stream
);

  // Every row read by the sweep goes through two converters. A parked stream
  // is placed once its start time is near, and the stop key is taken once the
  // stop time is near, both well before a frame can come into the window.
  localparam stime_t PLACE_LEAD = STIME_W'(LOOKAHEAD_BYTES + 2 * WORD_BYTES);
  localparam logic [GATE_NUM_W-1:0] WAIT_LIMIT = GATE_NUM_W'(2560);
  localparam int CONV_LAT = VISIT_LAT - TBL_RD_LAT;  // stages of vt_sched_tconv
  localparam int DROP_W = $clog2(VISIT_LAT);

  logic [TX_STREAMS-1:0] parked_r;  // started, waiting for the sweep to place frame 0
  logic [TX_STREAMS-1:0] parked_nxt;
  logic [TX_STREAMS-1:0] stop_valid_r;  // stop key known
  logic [TX_STREAMS-1:0] stop_valid_nxt;
  logic [TX_STREAMS-1:0] stop_retake_r;  // a commit came after the stop key was taken
  logic [TX_STREAMS-1:0] stop_retake_nxt;

  // CONVERTERS
  tod_t start_time;
  tod_t stop_time;
  logic [1:0] time_ctrl;  // STOP_AT, START_AT
  logic start_valid;
  logic [TX_SID_W-1:0] start_row;
  logic start_at;
  logic start_near;
  stime_t start_key;
  logic stop_conv_valid;
  logic [TX_SID_W-1:0] stop_row;
  logic stop_at;
  logic stop_near;
  stime_t stop_conv_key;

  always_comb begin
    time_ctrl       = row_word(i_rsp_data, WORD_TIME_CTRL) [1:0];
    start_time.sec  = row_word(i_rsp_data, EXT_START);
    start_time.ns   = row_word(i_rsp_data, EXT_START + 1);
    start_time.frac = row_word(i_rsp_data, EXT_START + 2);
    stop_time.sec   = row_word(i_rsp_data, EXT_STOP);
    stop_time.ns    = row_word(i_rsp_data, EXT_STOP + 1);
    stop_time.frac  = '0;
  end

  vt_sched_tconv u_start_conv (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_rsp_valid),
      .i_row        (i_rsp_row),
      .i_flag       (time_ctrl[0]),
      .i_target     (start_time),
      .i_now        (i_tod),
      .i_stime      (i_stime),
      .i_inc_ns     (i_inc_ns),
      .i_inc_frac   (i_inc_frac),
      .i_slew_active(i_slew_active),
      .i_slew_frac  (i_slew_frac),
      .o_valid      (start_valid),
      .o_row        (start_row),
      .o_flag       (start_at),
      .o_near       (start_near),
      .o_key        (start_key)
  );

  vt_sched_tconv u_stop_conv (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_rsp_valid),
      .i_row        (i_rsp_row),
      .i_flag       (time_ctrl[1]),
      .i_target     (stop_time),
      .i_now        (i_tod),
      .i_stime      (i_stime),
      .i_inc_ns     (i_inc_ns),
      .i_inc_frac   (i_inc_frac),
      .i_slew_active(i_slew_active),
      .i_slew_frac  (i_slew_frac),
      .o_valid      (stop_conv_valid),
      .o_row        (stop_row),
      .o_flag       (stop_at),
      .o_near       (stop_near),
      .o_key        (stop_conv_key)
  );

  // DROPPED VISITS
  // A visit whose table read was granted before a commit or a SET or STEP
  // has read the old bank or converted on the old time base. Its result comes
  // in the cycle of the event or in the VISIT_LAT - 1 cycles after it, and is
  // dropped. The sweep reads those rows again at once.
  logic [DROP_W-1:0] drop_left_r;
  logic              visit_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_left_r <= '0;
    end else if (i_commit || i_jump) begin
      drop_left_r <= DROP_W'(VISIT_LAT - 1);
    end else if (drop_left_r != '0) begin
      drop_left_r <= drop_left_r - 1'b1;
    end
  end

  assign visit_drop = i_commit || i_jump || (drop_left_r != '0);

  // PLACEMENT
  // Frame 0 goes no earlier than the start key, the command's key and just
  // past the window, so that no frame released before it belongs after it.
  stime_t place_floor;

  always_comb begin
    place_floor = i_stime + PLACE_LEAD;
    o_place_key = i_gen_key[start_row];
    if (start_at && key_earlier(o_place_key, start_key)) begin
      o_place_key = start_key;
    end
    if (key_earlier(o_place_key, place_floor)) begin
      o_place_key = place_floor;
    end
    o_place = start_valid && parked_r[start_row] && i_running[start_row] &&
        !i_stale[start_row] && (!start_at || start_near) && !i_jump_wait && !visit_drop;
  end

  assign o_place_stream = start_row;

  // STOP KEYS
  // The stop keys (first column at or after the stop time) are kept in RAM
  // and read a cycle ahead: for the head while its key is not at hand, and
  // otherwise for the stream that the queue names as the next head. The
  // head's key is then held in a register while it stays the head. A key
  // written in the cycle of its read is forwarded, because the RAM returns
  // the old one then.
  logic                  stop_write;
  logic                  fetch_read;
  logic   [TX_SID_W-1:0] fetch_stream;
  logic   [ STIME_W-1:0] fetch_rdata;
  logic                  fetch_valid_r;
  logic   [TX_SID_W-1:0] fetch_stream_r;
  logic                  fetch_forward_r;
  stime_t                fetch_forward_key_r;
  stime_t                fetch_key;
  logic                  held_valid_r;
  logic   [TX_SID_W-1:0] held_stream_r;
  stime_t                held_key_r;
  logic                  held_hit;
  logic                  fetch_hit;
  logic                  head_known;
  stime_t                head_stop_key;

  // The key is taken once after a start or a commit. A later visit must not
  // move it, because once STOP has passed the converter returns the visited
  // column, which would let frames keyed after STOP through.
  assign stop_write = stop_conv_valid && i_running[stop_row] && !visit_drop &&
      (!stop_valid_r[stop_row] || stop_retake_r[stop_row]);

  assign held_hit = held_valid_r && (held_stream_r == i_head_stream);
  assign fetch_hit = fetch_valid_r && (fetch_stream_r == i_head_stream);
  assign head_known = held_hit || fetch_hit;
  assign fetch_key = fetch_forward_r ? fetch_forward_key_r : stime_t'(fetch_rdata);
  assign head_stop_key = held_hit ? held_key_r : fetch_key;

  always_comb begin
    if (i_head_valid && !head_known) begin
      fetch_read   = 1'b1;
      fetch_stream = i_head_stream;
    end else begin
      fetch_read   = i_next_valid;
      fetch_stream = i_next_stream;
    end
  end

  vt_ram_1r1w #(
      .WIDTH(STIME_W),
      .DEPTH(TX_STREAMS)
  ) u_stop_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n && stop_write),
      .i_waddr(stop_row),
      .i_wdata(stop_conv_key),
      .i_re   (i_rst_n && fetch_read),
      .i_raddr(fetch_stream),
      .o_rdata(fetch_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      held_valid_r  <= 1'b0;
    end else begin
      fetch_valid_r <= fetch_read;
      held_valid_r  <= i_head_valid && head_known;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_stream_r <= fetch_stream;
    fetch_forward_r <= stop_write && (stop_row == fetch_stream);
    fetch_forward_key_r <= stop_conv_key;
    held_stream_r <= i_head_stream;
    held_key_r <= (stop_write && (stop_row == i_head_stream)) ? stop_conv_key : head_stop_key;
  end

  // STOP
  // A head at or after its stream's stop key ends the stream instead of
  // leaving. Commands and commits go first and the head waits for them, and
  // it also waits for its key when that was not read ahead.
  // An absolute-time stream compares STOP in time of day instead.
  logic stop_armed;
  logic stop_hit;
  logic stop_wait;
  logic repark_hit;

  assign stop_armed = i_head_valid && stop_valid_r[i_head_stream] && !i_absolute[i_head_stream];
  assign stop_hit = stop_armed && head_known && !key_earlier(i_head_key, head_stop_key);
  assign stop_wait = stop_armed && !head_known;
  assign o_stop = stop_hit && !i_hold;
  assign o_stop_stream = i_head_stream;

  // SET AND STEP WAIT
  // While a command waits, every placed frame 0 is removed, one stream per
  // cycle, and its stream parked again. The next stream is found a cycle
  // ahead and taken only if still placed. The walk starts a cycle after the
  // wait, because a frame 0 popped just before it is released then.
  logic                  jump_wait_r;
  logic                  walk_valid_r;
  logic [  TX_SID_W-1:0] walk_stream_r;
  logic [TX_STREAMS-1:0] walk_left;
  logic                  walk_found;
  logic [  TX_SID_W-1:0] walk_next;

  // The lowest stream left is found in groups of 16, then within the group.
  localparam int WALK_GROUP = 16;
  localparam int WALK_GROUPS = TX_STREAMS / WALK_GROUP;
  localparam int WALK_IN_W = $clog2(WALK_GROUP);

  logic [WALK_GROUPS-1:0] group_any;
  logic [WALK_IN_W-1:0] group_first[WALK_GROUPS];
  logic [TX_SID_W-WALK_IN_W-1:0] group_pick;

  always_comb begin
    walk_left = i_placed;
    if (o_repark) begin
      walk_left[o_repark_stream] = 1'b0;
    end

    for (int g = 0; g < WALK_GROUPS; g++) begin
      group_any[g]   = |walk_left[g*WALK_GROUP+:WALK_GROUP];
      group_first[g] = '0;
      for (int i = WALK_GROUP - 1; i >= 0; i--) begin
        if (walk_left[g*WALK_GROUP+i]) begin
          group_first[g] = WALK_IN_W'(i);
        end
      end
    end

    group_pick = '0;
    for (int g = WALK_GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_pick = (TX_SID_W - WALK_IN_W)'(g);
      end
    end

    walk_found = |group_any;
    walk_next  = {group_pick, group_first[group_pick]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_wait_r  <= 1'b0;
      walk_valid_r <= 1'b0;
    end else begin
      jump_wait_r  <= i_jump_wait;
      walk_valid_r <= walk_found;
    end
    walk_stream_r <= walk_next;
  end

  assign repark_hit = walk_valid_r && i_jump_wait && jump_wait_r && i_placed[walk_stream_r];
  assign o_repark = repark_hit && !i_hold && !o_stop;
  assign o_hold_hit = stop_hit || repark_hit;
  assign o_repark_stream = walk_stream_r;
  assign o_release_hold = (i_jump_wait && i_head_valid && i_placed[i_head_stream]) || stop_wait;

  // Gated frames are numbered in release order, which is also their launch
  // order. The command may apply once every released one has started. At the
  // wait limit the ones still waiting are freed from the gate instead: the
  // launch gate ignores the time of day for frames numbered below o_gate_free.
  // Outside a limit the number follows the launches seen here, which never
  // run ahead of the gate's own count.
  logic [GATE_NUM_W-1:0] released_r;  // gated frames released
  logic [GATE_NUM_W-1:0] launched_r;  // gated frames started
  logic [GATE_NUM_W-1:0] free_r;
  logic [GATE_NUM_W-1:0] free_left;
  logic [GATE_NUM_W-1:0] wait_count_r;
  logic                  wait_limit;
  logic                  freeing;
  logic                  jump_go_r;

  assign free_left  = free_r - launched_r;
  assign freeing    = (free_left != '0) && !free_left[GATE_NUM_W-1];
  assign wait_limit = (wait_count_r == WAIT_LIMIT);

  // The permission is registered here and used as it arrives by the time of
  // day, so the port carries no logic. It is set in reset, because nothing is
  // gated then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r   <= '0;
      launched_r   <= '0;
      free_r       <= '0;
      wait_count_r <= '0;
      jump_go_r    <= 1'b1;
    end else begin
      jump_go_r <= (i_placed == '0) && (wait_limit || ((released_r == launched_r) && !i_rel_gated));
      released_r <= released_r + GATE_NUM_W'(i_rel_gated);
      launched_r <= launched_r + GATE_NUM_W'(i_gate_launch);

      if (!i_jump_wait || i_jump) begin
        wait_count_r <= '0;
      end else if (!wait_limit) begin
        wait_count_r <= wait_count_r + 1'b1;
      end

      if (wait_limit) begin
        free_r <= released_r;
      end else if (!freeing) begin
        free_r <= launched_r;
      end
    end
  end

  assign o_gate_free = free_r;
  assign o_jump_go   = jump_go_r;

  // STATE UPDATE
  // Commands win over the sweep on one stream.
  always_comb begin
    parked_nxt      = parked_r;
    stop_valid_nxt  = stop_valid_r;
    stop_retake_nxt = stop_retake_r;

    if (o_place) begin
      parked_nxt[start_row] = 1'b0;
    end

    if (o_repark) begin
      parked_nxt[o_repark_stream] = 1'b1;
    end

    if (stop_write) begin
      stop_valid_nxt[stop_row]  = stop_at && stop_near;
      stop_retake_nxt[stop_row] = 1'b0;
    end

    if (i_commit || i_jump) begin
      stop_retake_nxt = '1;
    end

    if (o_stop) begin
      stop_valid_nxt[i_head_stream] = 1'b0;
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_stop[s]) begin
        parked_nxt[s]     = 1'b0;
        stop_valid_nxt[s] = 1'b0;
      end
      if (i_start[s]) begin
        parked_nxt[s]     = i_park[s];
        stop_valid_nxt[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r      <= '0;
      stop_valid_r  <= '0;
      stop_retake_r <= '0;
    end else begin
      parked_r      <= parked_nxt;
      stop_valid_r  <= stop_valid_nxt;
      stop_retake_r <= stop_retake_nxt;
    end
  end

  assign o_parked = parked_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parked_r & ~i_running) == '0)
  else $error("vt_sched_timed: parked stream not running");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start & i_stop) == '0)
  else $error("vt_sched_timed: start and stop of one stream in one cycle");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gate_launch |-> (released_r != launched_r) || i_rel_gated)
  else $error("vt_sched_timed: gated launch with no gated frame released");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jump_wait_r |-> !i_rel_gated)
  else $error("vt_sched_timed: gated frame released while a SET or STEP waits");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_place |-> parked_r[start_row])
  else $error("vt_sched_timed: frame 0 placed for a stream that is not parked");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_repark |-> !parked_r[o_repark_stream])
  else $error("vt_sched_timed: stream parked again while parked");

  // The converters take CONV_LAT cycles, which the drop window assumes.
  logic [CONV_LAT-1:0] conv_valid_r;
  logic [TX_SID_W-1:0] conv_row_r   [CONV_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conv_valid_r <= '0;
    end else begin
      conv_valid_r <= {conv_valid_r[CONV_LAT-2:0], i_rsp_valid};
    end
    conv_row_r[0] <= i_rsp_row;
    for (int stage = 1; stage < CONV_LAT; stage++) begin
      conv_row_r[stage] <= conv_row_r[stage-1];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_valid == conv_valid_r[CONV_LAT-1]) && (stop_conv_valid == conv_valid_r[CONV_LAT-1]))
  else $error("vt_sched_timed: converter latency differs from VISIT_LAT");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_valid |-> (start_row == conv_row_r[CONV_LAT-1]) && (stop_row == conv_row_r[CONV_LAT-1]))
  else $error("vt_sched_timed: converted row differs from the row read");

  // No stop key, retake clear or frame 0 comes from a read granted before the
  // last commit or SET or STEP.
  int unsigned since_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_event_r <= VISIT_LAT;
    end else if (i_commit || i_jump) begin
      since_event_r <= 1;
    end else if (since_event_r < VISIT_LAT) begin
      since_event_r <= since_event_r + 1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_write || o_place |-> !(i_commit || i_jump) && (since_event_r >= VISIT_LAT))
  else $error("vt_sched_timed: visit result taken from a read before a commit or SET or STEP");

  // The stop key used for the head is the one last written for its stream.
  stime_t stop_key_model[TX_STREAMS];

  always_ff @(posedge i_clk) begin
    if (stop_write) begin
      stop_key_model[stop_row] <= stop_conv_key;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_armed && head_known |-> (head_stop_key == stop_key_model[i_head_stream]))
  else $error("vt_sched_timed: stop key of the head differs from the one written");
`endif

endmodule
