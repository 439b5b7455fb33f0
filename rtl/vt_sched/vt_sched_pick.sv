// Stream pick for the generator, with the release hand-over.
module vt_sched_pick
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [TX_STREAMS-1:0] i_can_generate,
    input logic [1:0] i_need[TX_STREAMS],
    input logic i_pop,
    input logic [TX_SID_W-1:0] i_pop_stream,
    input kill_t i_kill,
    output logic o_pick_try,  // a pick before the kill
    output logic o_pick_valid,
    output logic [TX_SID_W-1:0] o_pick_stream,
    output logic [3:0] o_pick_from,  // hand-over, deferred, refill, picker
    output logic [TX_SID_W-1:0] o_from_stream[4],
    output logic [3:0] o_refill_take,  // refill slot of the pick when it is from a refill
    output logic [TX_SID_W-1:0] o_refill_stream[4],
    output logic o_g1_valid,
    output logic [TX_SID_W-1:0] o_g1_stream
);

  // A release hands its stream straight to the generator, so the frame after
  // next of that stream is in the queue four cycles after the release.
  // Other work comes from a picker two cycles ahead, streams with nothing
  // pending first: the lowest wanting stream of each group of 16, then the
  // lowest group. A stream is never picked in two consecutive cycles, because
  // its state is written back two cycles after the pick.
  localparam int GROUP_W = 16;
  localparam int GROUPS = TX_STREAMS / GROUP_W;
  localparam int MEMBER_W = $clog2(GROUP_W);
  localparam int REFILL_SLOTS = 4;

  logic                    g1_valid_r;
  logic [    TX_SID_W-1:0] g1_stream_r;
  logic                    pre_valid_r;
  logic [    TX_SID_W-1:0] pre_stream_r;
  logic                    pre_valid_nxt;
  logic [    TX_SID_W-1:0] pre_stream_nxt;
  logic [  TX_STREAMS-1:0] want;
  logic [  TX_STREAMS-1:0] want_first;
  logic [      GROUPS-1:0] group_first_nxt;  // a stream with nothing pending
  logic [      GROUPS-1:0] group_any_nxt;
  logic [    MEMBER_W-1:0] group_first_member_nxt                                  [      GROUPS];
  logic [    MEMBER_W-1:0] group_any_member_nxt                                    [      GROUPS];
  logic [      GROUPS-1:0] group_first_r;
  logic [      GROUPS-1:0] group_any_r;
  logic [    MEMBER_W-1:0] group_first_member_r                                    [      GROUPS];
  logic [    MEMBER_W-1:0] group_any_member_r                                      [      GROUPS];
  logic [      GROUPS-1:0] take_first;
  logic [      GROUPS-1:0] take_any;
  logic [    TX_SID_W-1:0] first_stream                                            [      GROUPS];
  logic [    TX_SID_W-1:0] any_stream                                              [      GROUPS];
  logic                    fast_ok;
  logic                    slow_ok;
  logic                    defer_ok;
  logic                    defer_valid_r;
  logic [    TX_SID_W-1:0] defer_stream_r;
  logic                    refill_ok;
  logic [    TX_SID_W-1:0] refill_stream;
  logic [REFILL_SLOTS-1:0] refill_valid_r;
  logic [    TX_SID_W-1:0] refill_stream_r                                         [REFILL_SLOTS];
  logic [REFILL_SLOTS-1:0] refill_ready;
  logic [REFILL_SLOTS-1:0] refill_live;
  logic [REFILL_SLOTS-1:0] refill_take;
  logic [REFILL_SLOTS-1:0] refill_hit;  // a slot already holds the released stream
  logic [REFILL_SLOTS-1:0] refill_load;
  logic                    kill_hit;  // the picked stream is killed

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      want[s] = i_can_generate[s] && (i_need[s] != '0) &&
          !(pre_valid_r && (pre_stream_r == TX_SID_W'(s))) &&
          !(g1_valid_r && (g1_stream_r == TX_SID_W'(s)));
      want_first[s] = want[s] && (i_need[s] == 2'd2);
    end

    // First stage
    for (int group = 0; group < GROUPS; group++) begin
      group_first_nxt[group] = 1'b0;
      group_any_nxt[group] = 1'b0;
      group_first_member_nxt[group] = '0;
      group_any_member_nxt[group] = '0;
      for (int member = GROUP_W - 1; member >= 0; member--) begin
        if (want_first[group*GROUP_W+member]) begin
          group_first_nxt[group] = 1'b1;
          group_first_member_nxt[group] = MEMBER_W'(member);
        end
        if (want[group*GROUP_W+member]) begin
          group_any_nxt[group] = 1'b1;
          group_any_member_nxt[group] = MEMBER_W'(member);
        end
      end
    end

    // Second stage. A group's winner that went to the picker or the generator
    // since the first stage is passed over.
    for (int group = 0; group < GROUPS; group++) begin
      first_stream[group] = {TX_SID_W'(group) << MEMBER_W} | TX_SID_W'(group_first_member_r[group]);
      any_stream[group] = {TX_SID_W'(group) << MEMBER_W} | TX_SID_W'(group_any_member_r[group]);
      take_first[group] = group_first_r[group] &&
          !(pre_valid_r && (pre_stream_r == first_stream[group])) &&
          !(g1_valid_r && (g1_stream_r == first_stream[group]));
      take_any[group] = group_any_r[group] &&
          !(pre_valid_r && (pre_stream_r == any_stream[group])) &&
          !(g1_valid_r && (g1_stream_r == any_stream[group]));
    end
    pre_valid_nxt  = (take_first != '0) || (take_any != '0);
    pre_stream_nxt = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (take_any[group] && (take_first == '0)) begin
        pre_stream_nxt = any_stream[group];
      end
      if (take_first[group]) begin
        pre_stream_nxt = first_stream[group];
      end
    end

    fast_ok = i_pop && i_can_generate[i_pop_stream] &&
        !(g1_valid_r && (g1_stream_r == i_pop_stream));
    defer_ok = defer_valid_r && i_can_generate[defer_stream_r] &&
        (i_need[defer_stream_r] != '0) && !(g1_valid_r && (g1_stream_r == defer_stream_r));
    slow_ok = pre_valid_r && i_can_generate[pre_stream_r] && (i_need[pre_stream_r] != '0) &&
        !(g1_valid_r && (g1_stream_r == pre_stream_r));
    // Refill choice, lowest ready slot first
    refill_ok = 1'b0;
    refill_stream = refill_stream_r[0];
    refill_take = '0;
    for (int slot = 0; slot < REFILL_SLOTS; slot++) begin
      refill_live[slot] = refill_valid_r[slot] && i_can_generate[refill_stream_r[slot]] &&
          (i_need[refill_stream_r[slot]] != '0);
      refill_ready[slot] = refill_live[slot] &&
          !(g1_valid_r && (g1_stream_r == refill_stream_r[slot]));
      refill_hit[slot] = refill_valid_r[slot] && (refill_stream_r[slot] == i_pop_stream);
    end
    for (int slot = REFILL_SLOTS - 1; slot >= 0; slot--) begin
      if (refill_ready[slot]) begin
        refill_ok     = 1'b1;
        refill_stream = refill_stream_r[slot];
        refill_take   = REFILL_SLOTS'(1) << slot;
      end
    end

    // Pick select. The kill compare is made on each source before the select,
    // and the source is given out, so that users of the pick can look up each
    // source stream in parallel with the release decision.
    o_from_stream[0] = i_pop_stream;
    o_from_stream[1] = defer_stream_r;
    o_from_stream[2] = refill_stream;
    o_from_stream[3] = pre_stream_r;
    o_pick_from = {
      !fast_ok && !defer_ok && !refill_ok,
      !fast_ok && !defer_ok && refill_ok,
      !fast_ok && defer_ok,
      fast_ok
    };
    o_pick_stream = '0;
    kill_hit = 1'b0;
    for (int source = 0; source < 4; source++) begin
      if (o_pick_from[source]) begin
        o_pick_stream = o_pick_stream | o_from_stream[source];
        kill_hit = kill_hit | kill_hits(i_kill, o_from_stream[source]);
      end
    end
    o_pick_try   = i_rst_n && (fast_ok || defer_ok || refill_ok || slow_ok);
    o_pick_valid = o_pick_try && !kill_hit;
  end

  // A release that meets its own stream in the first stage is handed over
  // one cycle later instead of waiting for the picker.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_first_r <= '0;
      group_any_r   <= '0;
    end else begin
      group_first_r <= group_first_nxt;
      group_any_r   <= group_any_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    group_first_member_r <= group_first_member_nxt;
    group_any_member_r   <= group_any_member_nxt;
  end

  // REFILL
  // A release of a stream with one free slot hands the stream over and leaves
  // that slot free. The picker's own request for the stream comes four cycles
  // later, together with the next release, and is lost in the hand-over, so
  // the stream would settle at one frame per loop. The free slot is therefore
  // held in a refill slot and picked two cycles after the release, or later
  // when the hand-over or a deferred release takes the pick. Several streams
  // can be released with one free slot within two cycles, so there are four
  // slots. A slot stays until its stream has no free slot left or stops.
  always_comb begin
    refill_load = '0;
    if (fast_ok && (i_need[i_pop_stream] == 2'd1) && (refill_hit == '0)) begin
      for (int slot = REFILL_SLOTS - 1; slot >= 0; slot--) begin
        if (!refill_valid_r[slot] || !refill_live[slot]) begin
          refill_load = REFILL_SLOTS'(1) << slot;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_valid_r <= '0;
    end else begin
      for (int slot = 0; slot < REFILL_SLOTS; slot++) begin
        if (refill_load[slot]) begin
          refill_valid_r[slot] <= 1'b1;
        end else if (!refill_live[slot] ||
                     (refill_take[slot] && o_pick_valid && !fast_ok && !defer_ok)) begin
          refill_valid_r[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < REFILL_SLOTS; slot++) begin
      if (refill_load[slot]) begin
        refill_stream_r[slot] <= i_pop_stream;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r    <= 1'b0;
      pre_stream_r   <= '0;
      g1_valid_r     <= 1'b0;
      g1_stream_r    <= '0;
      defer_valid_r  <= 1'b0;
      defer_stream_r <= '0;
    end else begin
      pre_valid_r    <= pre_valid_nxt;
      pre_stream_r   <= pre_stream_nxt;
      g1_valid_r     <= o_pick_valid;
      g1_stream_r    <= o_pick_stream;
      defer_valid_r  <= i_pop && !fast_ok;
      defer_stream_r <= i_pop_stream;
    end
  end

  assign o_g1_valid      = g1_valid_r;
  assign o_g1_stream     = g1_stream_r;
  assign o_refill_take   = refill_take;
  assign o_refill_stream = refill_stream_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pick_valid |-> i_can_generate[o_pick_stream])
  else $error("vt_sched: pick of a stream that cannot generate");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pick_valid && g1_valid_r |-> (o_pick_stream != g1_stream_r))
  else $error("vt_sched: stream picked in two consecutive cycles");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(o_pick_from))
  else $error("vt_sched: pick from no source or from two");
  for (genvar slot = 0; slot < REFILL_SLOTS; slot++) begin : g_refill_check
    for (genvar other = slot + 1; other < REFILL_SLOTS; other++) begin : g_other
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          refill_valid_r[slot] && refill_valid_r[other] |->
          (refill_stream_r[slot] != refill_stream_r[other]))
      else $error("vt_sched: one stream in two refill slots");
    end
  end
`endif

endmodule
