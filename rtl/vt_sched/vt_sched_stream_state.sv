// Per-stream run state, slot counts and keys of the scheduler.
module vt_sched_stream_state
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Timed and absolute-time placement of the next frame
    input logic i_place,
    input logic [TX_SID_W-1:0] i_place_stream,
    input stime_t i_place_key,
    input logic i_abs_place,
    input logic [TX_SID_W-1:0] i_abs_place_stream,
    input stime_t i_abs_place_key,
    // Queue, pick and generator
    input logic i_pop,
    input logic [TX_SID_W-1:0] i_pop_stream,
    input logic i_pick_valid,
    input logic [TX_SID_W-1:0] i_pick_stream,
    input logic i_ins_valid,
    input logic i_ins_apply,
    input logic [TX_SID_W-1:0] i_ins_stream,
    input logic i_ins_last,
    input logic i_gen_apply,
    input logic [TX_SID_W-1:0] i_gen_stream,
    input logic i_gen_absolute,
    input logic i_gen_next_fresh,
    input stime_t i_gen_next_key,
    // Release
    input logic i_rel_valid,
    input logic [TX_SID_W-1:0] i_rel_stream,
    input stime_t i_rel_key,
    input logic i_rel_last,
    input logic i_rel_first,
    // Table refresh
    input logic i_rsp_accept,
    input logic [TX_SID_W-1:0] i_rsp_row,
    input logic i_rsp_startable,
    input logic i_regen_apply,
    input logic [TX_SID_W-1:0] i_regen_stream,
    input refresh_e i_regen_action,
    input logic i_regen_fresh,
    input stime_t i_regen_key,
    // Absolute time, commands and commits
    input logic [TX_STREAMS-1:0] i_abs_kind,
    input logic [TX_STREAMS-1:0] i_abs_done,
    input logic i_abs_flush,
    input logic i_jump,
    input logic i_time_stop,
    input logic [TX_SID_W-1:0] i_time_stop_stream,
    input logic i_repark,
    input logic [TX_SID_W-1:0] i_repark_stream,
    input stime_t i_stime,
    input logic [TX_STREAMS-1:0] i_start,
    input logic [TX_STREAMS-1:0] i_stop,
    input stime_t i_start_key,
    input logic i_commit,
    output logic [TX_STREAMS-1:0] o_running,
    output logic            [TX_STREAMS-1:0] o_stale,           // cached configuration not yet read from the active bank
    output logic [TX_STREAMS-1:0] o_startable,
    output logic [TX_STREAMS-1:0] o_gen_done,  // the last frame of the repeat count is generated
    output logic [1:0] o_need[TX_STREAMS],  // free pending slots
    output logic [1:0] o_queued[TX_STREAMS],  // live queue entries
    output logic            [TX_STREAMS-1:0] o_gen_fresh,       // next frame is frame 0, taken from the configuration
    output stime_t o_gen_key[TX_STREAMS],  // next key before the clamp
    output logic [TX_STREAMS-1:0] o_gen_exact,  // next frame is the first after a commit
    output logic [TX_STREAMS-1:0] o_com_any,  // a frame was released since the start
    output stime_t o_com_key[TX_STREAMS],  // last released key, or the first key
    output logic [TX_STREAMS-1:0] o_placed  // frame 0 of a timed start placed and not yet released
);

  logic   [TX_STREAMS-1:0] running_r;
  logic   [TX_STREAMS-1:0] running_nxt;
  logic   [TX_STREAMS-1:0] stale_r;
  logic   [TX_STREAMS-1:0] stale_nxt;
  logic   [TX_STREAMS-1:0] startable_r;
  logic   [TX_STREAMS-1:0] startable_nxt;
  logic   [TX_STREAMS-1:0] gen_done_r;
  logic   [TX_STREAMS-1:0] gen_done_nxt;
  logic   [           1:0] need_r        [TX_STREAMS];
  logic   [           1:0] need_nxt      [TX_STREAMS];
  logic   [           1:0] queued_r      [TX_STREAMS];
  logic   [           1:0] queued_nxt    [TX_STREAMS];
  logic   [TX_STREAMS-1:0] gen_fresh_r;
  logic   [TX_STREAMS-1:0] gen_fresh_nxt;
  logic   [TX_STREAMS-1:0] gen_exact_r;
  logic   [TX_STREAMS-1:0] gen_exact_nxt;
  stime_t                  gen_key_r     [TX_STREAMS];
  stime_t                  gen_key_nxt   [TX_STREAMS];
  logic   [TX_STREAMS-1:0] com_any_r;
  logic   [TX_STREAMS-1:0] com_any_nxt;
  stime_t                  com_key_r     [TX_STREAMS];
  stime_t                  com_key_nxt   [TX_STREAMS];
  logic   [TX_STREAMS-1:0] placed_r;
  logic   [TX_STREAMS-1:0] placed_nxt;

  // STATE UPDATE
  // Pipeline events first, then commands, then a commit, which win in that
  // order when they meet on one stream.
  always_comb begin
    running_nxt   = running_r;
    stale_nxt     = stale_r;
    startable_nxt = startable_r;
    gen_done_nxt  = gen_done_r;
    need_nxt      = need_r;
    queued_nxt    = queued_r;
    gen_fresh_nxt = gen_fresh_r;
    gen_exact_nxt = gen_exact_r;
    gen_key_nxt   = gen_key_r;
    com_any_nxt   = com_any_r;
    com_key_nxt   = com_key_r;
    placed_nxt    = placed_r;

    if (i_place) begin
      gen_key_nxt[i_place_stream] = i_place_key;
      com_key_nxt[i_place_stream] = i_place_key;
      placed_nxt[i_place_stream]  = 1'b1;
    end

    if (i_abs_place) begin
      gen_key_nxt[i_abs_place_stream] = i_abs_place_key;
    end

    if (i_pop) begin
      need_nxt[i_pop_stream]   = need_nxt[i_pop_stream] + 1'b1;
      queued_nxt[i_pop_stream] = queued_nxt[i_pop_stream] - 1'b1;
    end

    if (i_pick_valid) begin
      need_nxt[i_pick_stream] = need_nxt[i_pick_stream] - 1'b1;
    end

    if (i_ins_apply) begin
      queued_nxt[i_ins_stream] = queued_nxt[i_ins_stream] + 1'b1;
      if (i_ins_last) begin
        gen_done_nxt[i_ins_stream] = 1'b1;
      end
    end

    // An absolute-time stream keeps the key of this frame until its next one
    // is placed.
    if (i_gen_apply) begin
      gen_fresh_nxt[i_gen_stream] = i_gen_next_fresh;
      gen_exact_nxt[i_gen_stream] = 1'b0;
      if (!i_gen_absolute) begin
        gen_key_nxt[i_gen_stream] = i_gen_next_key;
      end
    end

    if (i_rel_valid) begin
      com_any_nxt[i_rel_stream] = 1'b1;
      com_key_nxt[i_rel_stream] = i_rel_key;
      if (i_rel_last) begin
        running_nxt[i_rel_stream] = 1'b0;
      end
      if (i_rel_first) begin
        placed_nxt[i_rel_stream] = 1'b0;
      end
    end

    // An absolute-time stream past STOP ends once its frames have left.
    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_abs_done[s] && (queued_r[s] == '0) &&
          !(i_ins_valid && (i_ins_stream == TX_SID_W'(s)))) begin
        running_nxt[s] = 1'b0;
      end
    end

    if (i_rsp_accept) begin
      startable_nxt[i_rsp_row] = i_rsp_startable;
    end

    if (i_regen_apply) begin
      stale_nxt[i_regen_stream] = 1'b0;
      if (i_regen_action == REFRESH_IDLE) begin
        running_nxt[i_regen_stream] = 1'b0;
      end
      if ((i_regen_action == REFRESH_FRESH) || (i_regen_action == REFRESH_ADVANCE)) begin
        gen_fresh_nxt[i_regen_stream] = i_regen_fresh;
        gen_exact_nxt[i_regen_stream] = !i_abs_kind[i_regen_stream];
        gen_key_nxt[i_regen_stream]   = i_regen_key;
      end
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_abs_flush && i_abs_kind[s]) begin
        need_nxt[s]   = 2'd2;
        queued_nxt[s] = '0;
      end
      if (i_jump && i_abs_kind[s] && running_r[s]) begin
        stale_nxt[s] = 1'b1;
      end
    end

    if (i_time_stop) begin
      running_nxt[i_time_stop_stream] = 1'b0;
      need_nxt[i_time_stop_stream]    = '0;
      queued_nxt[i_time_stop_stream]  = '0;
    end

    // A frame 0 removed by a SET or STEP is generated again once placed on
    // the new time base, with no floor left from the old one.
    if (i_repark) begin
      need_nxt[i_repark_stream]      = 2'd2;
      queued_nxt[i_repark_stream]    = '0;
      gen_done_nxt[i_repark_stream]  = 1'b0;
      gen_fresh_nxt[i_repark_stream] = 1'b1;
      gen_exact_nxt[i_repark_stream] = 1'b0;
      gen_key_nxt[i_repark_stream]   = i_stime;
      com_key_nxt[i_repark_stream]   = i_stime;
      placed_nxt[i_repark_stream]    = 1'b0;
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_stop[s]) begin
        running_nxt[s] = 1'b0;
        need_nxt[s]    = '0;
        queued_nxt[s]  = '0;
      end
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_start[s]) begin
        running_nxt[s]   = 1'b1;
        gen_done_nxt[s]  = 1'b0;
        need_nxt[s]      = 2'd2;
        queued_nxt[s]    = '0;
        gen_fresh_nxt[s] = 1'b1;
        gen_exact_nxt[s] = 1'b0;
        gen_key_nxt[s]   = i_start_key;
        com_any_nxt[s]   = 1'b0;
        com_key_nxt[s]   = i_start_key;
      end
    end

    if (i_commit) begin
      stale_nxt    = '1;
      gen_done_nxt = '0;
      for (int s = 0; s < TX_STREAMS; s++) begin
        need_nxt[s]   = 2'd2;
        queued_nxt[s] = '0;
      end
    end

    placed_nxt = placed_nxt & running_nxt & ~i_stop & ~i_start;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= '0;
      stale_r     <= '1;
      startable_r <= '0;
      gen_done_r  <= '0;
      gen_fresh_r <= '0;
      gen_exact_r <= '0;
      com_any_r   <= '0;
      placed_r    <= '0;
      for (int s = 0; s < TX_STREAMS; s++) begin
        need_r[s]   <= '0;
        queued_r[s] <= '0;
      end
    end else begin
      running_r   <= running_nxt;
      stale_r     <= stale_nxt;
      startable_r <= startable_nxt;
      gen_done_r  <= gen_done_nxt;
      gen_fresh_r <= gen_fresh_nxt;
      gen_exact_r <= gen_exact_nxt;
      com_any_r   <= com_any_nxt;
      placed_r    <= placed_nxt;
      need_r      <= need_nxt;
      queued_r    <= queued_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    gen_key_r <= gen_key_nxt;
    com_key_r <= com_key_nxt;
  end

  assign o_running   = running_r;
  assign o_stale     = stale_r;
  assign o_startable = startable_r;
  assign o_gen_done  = gen_done_r;
  assign o_need      = need_r;
  assign o_queued    = queued_r;
  assign o_gen_fresh = gen_fresh_r;
  assign o_gen_exact = gen_exact_r;
  assign o_gen_key   = gen_key_r;
  assign o_com_any   = com_any_r;
  assign o_com_key   = com_key_r;
  assign o_placed    = placed_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_apply |->
      (queued_r[i_ins_stream] < 2'd2) || (i_pop && (i_pop_stream == i_ins_stream)))
  else $error("vt_sched: third entry for one stream");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen_apply |-> !stale_r[i_gen_stream])
  else $error("vt_sched: generated frame of a stale stream");

  for (genvar s = 0; s < TX_STREAMS; s++) begin : g_stream
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r[s] <= 2'd2)
    else $error("vt_sched: stream %0d holds more than two entries", s);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queued_r[s]) + 32'(need_r[s]) <= 2)
    else $error("vt_sched: stream %0d pending count past two", s);
  end
`endif

endmodule
