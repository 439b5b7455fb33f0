// Stream pick for the generator, with the release hand-over.
module vt_sched_pick
  import vt_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TX_STREAMS-1:0] i_can_generate,
    input  logic [           1:0] i_need        [TX_STREAMS],
    input  logic                  i_pop,
    input  logic [  TX_SID_W-1:0] i_pop_stream,
    input  logic                  i_kill_valid,
    input  logic                  i_kill_all,
    input  logic [  TX_SID_W-1:0] i_kill_stream,
    output logic                  o_pick_valid,
    output logic [  TX_SID_W-1:0] o_pick_stream,
    output logic                  o_g1_valid,
    output logic [  TX_SID_W-1:0] o_g1_stream
);

  // A release hands its stream straight to the generator, so the frame after
  // next of that stream is in the queue four cycles after the release.
  // Other work comes from a picker one cycle ahead, streams with nothing
  // pending first. A stream is never picked in two consecutive cycles, because
  // its state is written back two cycles after the pick.
  logic                  g1_valid_r;
  logic [  TX_SID_W-1:0] g1_stream_r;
  logic                  pre_valid_r;
  logic [  TX_SID_W-1:0] pre_stream_r;
  logic                  pre_valid_nxt;
  logic [  TX_SID_W-1:0] pre_stream_nxt;
  logic [TX_STREAMS-1:0] want;
  logic [TX_STREAMS-1:0] want_first;
  logic [TX_STREAMS-1:0] want_pick;
  logic                  fast_ok;
  logic                  slow_ok;
  logic                  defer_ok;
  logic                  defer_valid_r;
  logic [  TX_SID_W-1:0] defer_stream_r;

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      want[s] = i_can_generate[s] && (i_need[s] != '0) &&
          !(pre_valid_r && (pre_stream_r == TX_SID_W'(s))) &&
          !(g1_valid_r && (g1_stream_r == TX_SID_W'(s)));
      want_first[s] = want[s] && (i_need[s] == 2'd2);
    end
    want_pick      = (want_first != '0) ? want_first : want;
    pre_valid_nxt  = (want_pick != '0);
    pre_stream_nxt = '0;
    for (int s = TX_STREAMS - 1; s >= 0; s--) begin
      if (want_pick[s]) begin
        pre_stream_nxt = TX_SID_W'(s);
      end
    end

    fast_ok = i_pop && i_can_generate[i_pop_stream] &&
        !(g1_valid_r && (g1_stream_r == i_pop_stream));
    defer_ok = defer_valid_r && i_can_generate[defer_stream_r] &&
        (i_need[defer_stream_r] != '0) && !(g1_valid_r && (g1_stream_r == defer_stream_r));
    slow_ok = pre_valid_r && i_can_generate[pre_stream_r] && (i_need[pre_stream_r] != '0) &&
        !(g1_valid_r && (g1_stream_r == pre_stream_r));
    if (fast_ok) begin
      o_pick_stream = i_pop_stream;
    end else if (defer_ok) begin
      o_pick_stream = defer_stream_r;
    end else begin
      o_pick_stream = pre_stream_r;
    end
    o_pick_valid = i_rst_n && (fast_ok || defer_ok || slow_ok) &&
        !(i_kill_valid && (i_kill_all || (o_pick_stream == i_kill_stream)));
  end

  // A release that meets its own stream in the first stage is handed over
  // one cycle later instead of waiting for the picker.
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

  assign o_g1_valid  = g1_valid_r;
  assign o_g1_stream = g1_stream_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pick_valid |-> i_can_generate[o_pick_stream])
  else $error("vt_sched: pick of a stream that cannot generate");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pick_valid && g1_valid_r |-> (o_pick_stream != g1_stream_r))
  else $error("vt_sched: stream picked in two consecutive cycles");
`endif

endmodule
