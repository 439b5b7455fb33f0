// Lower bounds on the next keys of absolute-time streams, for the release.
module vt_sched_abs_bound
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  stime_t                  i_stime,
    input  stime_t                  i_head_key,
    input  logic   [TX_STREAMS-1:0] i_clear,          // a start, commit, SET or STEP
    // Load bound
    input  logic   [TX_STREAMS-1:0] i_live_near,      // waiting for a compare at 1,000 ns
    input  logic   [TX_STREAMS-1:0] i_live_far,       // waiting for a compare at 2,400 ns
    input  logic                    i_issue,          // a limited operation issues
    input  logic   [  TX_SID_W-1:0] i_issue_stream,
    input  logic                    i_issue_far,
    input  logic                    i_search_start,
    input  logic   [  TX_SID_W-1:0] i_search_stream,
    input  logic                    i_stop,           // the key is at or after STOP
    input  logic   [  TX_SID_W-1:0] i_stop_stream,
    input  logic                    i_placed,
    input  logic   [  TX_SID_W-1:0] i_placed_stream,
    output logic   [TX_STREAMS-1:0] o_lift,
    // Follow bound
    input  logic                    i_cfg_write,
    input  logic   [  TX_SID_W-1:0] i_cfg_stream,
    input  logic                    i_cfg_long,       // ABS_PERIOD of 512 ns or more
    input  logic                    i_cfg_longer,     // ABS_PERIOD of 4,096 ns or more
    input  logic                    i_place,
    input  logic                    i_place_clamped,
    input  logic                    i_gen,            // an absolute-time frame is generated
    input  logic   [  TX_SID_W-1:0] i_gen_stream,
    input  logic                    i_apply,
    input  logic   [  TX_SID_W-1:0] i_apply_stream,
    input  logic                    i_regen,
    input  logic   [  TX_SID_W-1:0] i_regen_stream,
    output logic   [TX_STREAMS-1:0] o_follow,
    output logic   [TX_STREAMS-1:0] o_follow_far
);

  localparam int EPOCHS = 16;
  localparam int EPOCH_W = $clog2(EPOCHS);
  localparam int EPOCH_CYCLES_W = 5;
  // Columns of 1,000 ns and 2,400 ns at 100 ppm over 2.56 ns (12,498.7 and
  // 29,996.9 bytes), less the column before the key and a margin.
  localparam stime_t NEAR_LEAD = STIME_W'(12288);
  localparam stime_t FAR_LEAD = STIME_W'(29696);

  // LOAD BOUND
  // A loaded stream compares its first key with the time of day in a cycle c
  // after the issue of its limited operation. Its next key is then at or
  // after T(c) + 2,400 ns after a start or once a search begins, and at or
  // after T(c) + 1,000 ns otherwise. Until the issue the bound rises with the
  // schedule time. From the issue to the placement it stays at the schedule
  // time of an epoch that began at or before the issue. An epoch slot is
  // renewed only when no stream holds it, so a stream that is slow to resolve
  // keeps an older and lower bound.
  logic   [       EPOCH_W-1:0] epoch_r;
  logic   [EPOCH_CYCLES_W-1:0] epoch_count_r;
  stime_t                      epoch_near_r          [    EPOCHS];
  stime_t                      epoch_far_r           [    EPOCHS];
  logic   [        EPOCHS-1:0] epoch_used_r;
  logic   [        EPOCHS-1:0] epoch_used;
  logic   [       EPOCH_W-1:0] epoch_next;
  stime_t                      live_near_r;
  stime_t                      live_far_r;
  logic   [    TX_STREAMS-1:0] tag_valid_r;
  logic   [    TX_STREAMS-1:0] tag_valid_nxt;
  logic   [    TX_STREAMS-1:0] tag_far_r;
  logic   [    TX_STREAMS-1:0] tag_far_nxt;
  logic   [       EPOCH_W-1:0] tag_r                 [TX_STREAMS];
  logic   [        EPOCHS-1:0] head_before_near;
  logic   [        EPOCHS-1:0] head_before_far;
  logic                        head_before_live_near;
  logic                        head_before_live_far;

  assign epoch_next = epoch_r + 1'b1;

  always_comb begin
    epoch_used = '0;
    for (int s = 0; s < TX_STREAMS; s++) begin
      if (tag_valid_r[s]) begin
        epoch_used[tag_r[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r       <= '0;
      epoch_count_r <= '0;
      epoch_used_r  <= '0;
      for (int e = 0; e < EPOCHS; e++) begin
        epoch_near_r[e] <= i_stime;
        epoch_far_r[e]  <= i_stime;
      end
    end else begin
      epoch_count_r <= epoch_count_r + 1'b1;
      epoch_used_r  <= epoch_used;
      if ((epoch_count_r == '1) && !epoch_used_r[epoch_next]) begin
        epoch_r                  <= epoch_next;
        epoch_near_r[epoch_next] <= i_stime + NEAR_LEAD;
        epoch_far_r[epoch_next]  <= i_stime + FAR_LEAD;
      end
    end
    live_near_r <= i_stime + NEAR_LEAD;
    live_far_r  <= i_stime + FAR_LEAD;
  end

  // Tags
  always_comb begin
    tag_valid_nxt = tag_valid_r;
    tag_far_nxt   = tag_far_r;
    if (i_issue) begin
      tag_valid_nxt[i_issue_stream] = 1'b1;
      tag_far_nxt[i_issue_stream]   = i_issue_far;
    end
    if (i_search_start) begin
      tag_far_nxt[i_search_stream] = 1'b1;
    end
    if (i_placed) begin
      tag_valid_nxt[i_placed_stream] = 1'b0;
    end
    if (i_stop) begin
      tag_valid_nxt[i_stop_stream] = 1'b0;
    end
    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_clear[s]) begin
        tag_valid_nxt[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      tag_far_r   <= '0;
    end else begin
      tag_valid_r <= tag_valid_nxt;
      tag_far_r   <= tag_far_nxt;
    end
    if (i_issue) begin
      tag_r[i_issue_stream] <= epoch_r;
    end
  end

  // Head against the bounds
  always_comb begin
    head_before_live_near = key_earlier(i_head_key, live_near_r);
    head_before_live_far  = key_earlier(i_head_key, live_far_r);
    for (int e = 0; e < EPOCHS; e++) begin
      head_before_near[e] = key_earlier(i_head_key, epoch_near_r[e]);
      head_before_far[e]  = key_earlier(i_head_key, epoch_far_r[e]);
    end
    for (int s = 0; s < TX_STREAMS; s++) begin
      o_lift[s] = (i_live_near[s] && head_before_live_near) ||
          (i_live_far[s] && head_before_live_far) ||
          (tag_valid_r[s] && (tag_far_r[s] ? head_before_far[tag_r[s]] :
                                              head_before_near[tag_r[s]]));
    end
  end

  // FOLLOW BOUND
  // The next key of a loaded stream lies a period after the last one. A
  // frame placed at its own column (not behind the frames already released)
  // is followed at least 6,391 bytes later when the period is 512 ns or
  // more. Any placed frame lies at most the lookahead after its column, so
  // with a period of 4,096 ns or more the next key lies more than 26,500
  // bytes after it.
  logic [TX_STREAMS-1:0] long_r;
  logic [TX_STREAMS-1:0] longer_r;
  logic [TX_STREAMS-1:0] own_column_r;  // the key was placed at its column
  logic [TX_STREAMS-1:0] follow_r;
  logic [TX_STREAMS-1:0] follow_nxt;
  logic [TX_STREAMS-1:0] follow_far_r;
  logic [TX_STREAMS-1:0] follow_far_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      long_r       <= '0;
      longer_r     <= '0;
      own_column_r <= '0;
    end else begin
      if (i_cfg_write) begin
        long_r[i_cfg_stream]   <= i_cfg_long;
        longer_r[i_cfg_stream] <= i_cfg_longer;
      end
      if (i_place) begin
        own_column_r[i_placed_stream] <= !i_place_clamped;
      end
    end
  end

  always_comb begin
    follow_nxt     = follow_r;
    follow_far_nxt = follow_far_r;
    if (i_gen) begin
      follow_nxt[i_gen_stream]     = own_column_r[i_gen_stream] && long_r[i_gen_stream];
      follow_far_nxt[i_gen_stream] = longer_r[i_gen_stream];
    end
    if (i_placed) begin
      follow_nxt[i_placed_stream]     = 1'b0;
      follow_far_nxt[i_placed_stream] = 1'b0;
    end
    if (i_apply) begin
      follow_nxt[i_apply_stream]     = 1'b0;
      follow_far_nxt[i_apply_stream] = 1'b0;
    end
    if (i_regen) begin
      follow_nxt[i_regen_stream]     = 1'b0;
      follow_far_nxt[i_regen_stream] = 1'b0;
    end
    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_clear[s]) begin
        follow_nxt[s]     = 1'b0;
        follow_far_nxt[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_r     <= '0;
      follow_far_r <= '0;
    end else begin
      follow_r     <= follow_nxt;
      follow_far_r <= follow_far_nxt;
    end
  end

  assign o_follow     = follow_r;
  assign o_follow_far = follow_far_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((tag_valid_r | follow_r | follow_far_r) & $past(
      i_clear
  )) == '0)
  else $error("vt_sched_abs_bound: a bound outlived a start, commit, SET or STEP");
`endif

endmodule
