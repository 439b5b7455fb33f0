// Release of the queue head into the descriptor queue.
module vt_sched_release
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input stime_t i_stime,
    input logic i_gen_bank,
    input logic [TX_STREAMS-1:0] i_running,
    input logic [TX_STREAMS-1:0] i_stale,
    input logic [TX_STREAMS-1:0] i_gen_done,
    input logic [1:0] i_queued[TX_STREAMS],
    input stime_t i_gen_key[TX_STREAMS],
    input stime_t i_com_key[TX_STREAMS],
    input logic [TX_STREAMS-1:0] i_absolute,
    input logic [TX_STREAMS-1:0] i_lift,  // the head goes before the stream's load bound
    input logic [TX_STREAMS-1:0] i_follow,  // next key 6,144 bytes after the last released one
    input logic [TX_STREAMS-1:0] i_follow_far,  // next key 24,576 bytes after it
    output logic [TX_STREAMS-1:0] o_blocking,  // streams that held the head in the last cycle
    input logic i_head_valid,
    input entry_t i_head,
    input logic i_head_bank,
    input logic i_ins_valid,
    input logic i_ins_apply,
    input entry_t i_ins_entry,
    input pend_t i_ins_pend,
    output logic o_ins_bank,  // pending-frame bank of this cycle's insert
    input logic i_hold,
    input logic i_hold_absolute,  // a SET or STEP waits
    output logic o_pop,
    output logic o_rel_valid,
    output logic [TX_SID_W-1:0] o_rel_stream,
    output stime_t o_rel_key,
    output logic o_rel_last,
    output logic o_rel_first,
    output logic o_rel_gated,
    output logic o_rel_absolute,
    output tod_t o_rel_tod_key,
    output logic o_last_valid,
    output stime_t o_last_key,  // key of the last frame released
    output logic o_rel_bank,
    output com_row_t o_rel_row,
    output logic o_desc_valid,
    output tx_desc_t o_desc,
    input logic i_desc_ready
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam stime_t WINDOW_NEXT = STIME_W'(LOOKAHEAD_BYTES + WORD_BYTES);
  localparam stime_t FOLLOW_BYTES = STIME_W'(6144);
  localparam stime_t FOLLOW_FAR_BYTES = STIME_W'(24576);
  localparam int FOLLOW_W = 24;  // the released key lies within 2^23 bytes of the head

  // A running stream with no frame in the queue and more to generate may
  // still put a frame ahead of the head. Its next key before the clamp bounds
  // that frame from below, so the head is released only if it goes before
  // that bound. Until a commit has regenerated the stream, the bound is its
  // last released key. An absolute-time stream is placed no earlier than
  // the last key released by then, and behind it on a tie, so its bound does
  // not hold a head of the same key. One that is being loaded also has the
  // bound of its skip rule, which rises with the time of day, and one whose
  // last frame was placed at its own column is followed at least a period
  // later. A frame in the insert stage has already advanced the stream state
  // and is compared by itself.
  stime_t                       window_r;
  logic     [   TX_STREAMS-1:0] starving;
  logic     [   TX_STREAMS-1:0] blocking;
  stime_t                       floor_key;
  logic                         ahead_of_gen;
  logic                         in_window;
  logic                         out_space;
  logic     [  OUT_COUNT_W-1:0] out_count;
  logic                         rel_valid_r;
  stime_t                       rel_key_r;
  logic     [     TX_SID_W-1:0] rel_stream_r;
  logic                         rel_bank_r;
  logic     [$bits(pend_t)-1:0] pend_rdata;
  pend_t                        rel_pend;
  tx_desc_t                     rel_desc;
  logic                         out_ready;
  logic                         out_valid;

  wire                          unused_ins_absolute = i_ins_entry.absolute;

  // RELEASE DECISION
  always_ff @(posedge i_clk) begin
    window_r <= i_stime + WINDOW_NEXT;
  end

  logic [  FOLLOW_W-1:0] head_follow;  // the head less the follow distances
  logic [  FOLLOW_W-1:0] head_follow_far;
  logic [  FOLLOW_W-1:0] follow_diff                                        [TX_STREAMS];
  logic [  FOLLOW_W-1:0] follow_far_diff                                    [TX_STREAMS];
  logic [TX_STREAMS-1:0] follow_before;

  assign head_follow     = FOLLOW_W'(i_head.key - FOLLOW_BYTES);
  assign head_follow_far = FOLLOW_W'(i_head.key - FOLLOW_FAR_BYTES);

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      follow_diff[s] = head_follow - FOLLOW_W'(i_com_key[s]);
      follow_far_diff[s] = head_follow_far - FOLLOW_W'(i_com_key[s]);
      follow_before[s]   = (i_follow[s] && follow_diff[s][FOLLOW_W-1]) ||
          (i_follow_far[s] && follow_far_diff[s][FOLLOW_W-1]);
    end
  end

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      starving[s] = i_running[s] && !i_gen_done[s] && (i_queued[s] == '0) &&
          !(i_ins_valid && (i_ins_entry.stream == TX_SID_W'(s)));
      floor_key = i_stale[s] ? i_com_key[s] : i_gen_key[s];
      blocking[s] = starving[s] && !i_lift[s] && !key_earlier(i_head.key, floor_key) &&
          !follow_before[s] && !((i_head.key == floor_key) &&
                                 ((i_head.stream < TX_SID_W'(s)) || (i_absolute[s] && i_stale[s])));
    end
    ahead_of_gen = !i_ins_valid || (i_ins_entry.stream == i_head.stream) ||
        entry_before(i_head.key, i_head.stream, i_ins_entry.key, i_ins_entry.stream);
    in_window = !key_earlier(window_r, i_head.key);
    out_space = (32'(out_count) + 32'(rel_valid_r)) < OUT_DEPTH;
    o_pop = i_rst_n && i_head_valid && in_window && out_space && (blocking == '0) &&
        ahead_of_gen && !i_hold && !(i_hold_absolute && i_head.absolute);
  end

  logic [TX_STREAMS-1:0] blocking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocking_r <= '0;
    end else begin
      blocking_r <= i_head_valid ? blocking : '0;
    end
  end

  assign o_blocking = blocking_r;

  // RELEASE STAGE
  logic   last_valid_r;
  stime_t last_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r  <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      rel_valid_r <= o_pop;
      if (o_pop) begin
        last_valid_r <= 1'b1;
      end
    end
    if (o_pop) begin
      last_key_r <= i_head.key;
    end
  end

  assign o_last_valid = last_valid_r;
  assign o_last_key   = last_key_r;

  always_ff @(posedge i_clk) begin
    rel_key_r    <= i_head.key;
    rel_stream_r <= i_head.stream;
    rel_bank_r   <= i_gen_bank;
  end

  always_comb begin
    rel_pend          = pend_t'(pend_rdata);
    rel_desc.stream   = rel_stream_r;
    rel_desc.bank     = rel_bank_r;
    rel_desc.seq      = rel_pend.seq;
    rel_desc.index    = rel_pend.index;
    rel_desc.first    = rel_pend.first;
    rel_desc.len      = rel_pend.len;
    rel_desc.key      = rel_key_r;
    rel_desc.tod_gate = rel_pend.gated;
    rel_desc.tod_key  = rel_pend.tod_key;
  end

  // PENDING-FRAME BANKS
  // Two one-port banks hold the pending frames. The insert writes the bank
  // that the head's read leaves free, and the queue keeps that bank beside
  // the entry. The read then takes its bank from a register, and no live-value
  // table sits between the head and the macro pins.
  localparam int PEND_W = $bits(pend_t);

  logic [QUEUE_IDX_W-1:0] pend_waddr;
  logic [QUEUE_IDX_W-1:0] pend_raddr;
  logic                   pend_read;
  logic                   pend_write_bank;
  logic                   pend_bank_r;
  logic [     PEND_W-1:0] pend_bank_rdata [2];

  assign pend_waddr      = {i_ins_entry.stream, i_ins_entry.slot};
  assign pend_raddr      = {i_head.stream, i_head.slot};
  assign pend_read       = i_rst_n && i_head_valid;
  assign pend_write_bank = pend_read && !i_head_bank;
  assign o_ins_bank      = pend_write_bank;

  for (genvar bank = 0; bank < 2; bank++) begin : g_pend_bank
    logic read_here;
    logic write_here;

    assign read_here  = pend_read && (i_head_bank == 1'(bank));
    assign write_here = i_ins_apply && (pend_write_bank == 1'(bank));

    vt_ram_1p #(
        .WIDTH(PEND_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (read_here || write_here),
        .i_we   (write_here),
        .i_addr (write_here ? pend_waddr : pend_raddr),
        .i_wdata(i_ins_pend),
        .o_rdata(pend_bank_rdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_bank_r <= 1'b0;
    end else if (pend_read) begin
      pend_bank_r <= i_head_bank;
    end
  end

  assign pend_rdata = pend_bank_rdata[pend_bank_r];

  assign o_rel_valid  = rel_valid_r;
  assign o_rel_bank   = rel_bank_r;
  assign o_rel_stream = rel_stream_r;
  assign o_rel_key    = rel_key_r;
  assign o_rel_last   = rel_pend.last;
  assign o_rel_first  = rel_pend.first;
  assign o_rel_gated  = rel_pend.gated;
  assign o_rel_absolute = rel_pend.absolute;
  assign o_rel_tod_key = rel_pend.tod_key;

  always_comb begin
    o_rel_row.len      = rel_pend.len;
    o_rel_row.len_raw  = rel_pend.len_raw;
    o_rel_row.lfsr     = rel_pend.lfsr;
    o_rel_row.pos      = rel_pend.pos;
    o_rel_row.bursts   = rel_pend.bursts;
    o_rel_row.seq      = rel_pend.seq;
    o_rel_row.released = rel_pend.index + 1'b1;
  end

  // DESCRIPTOR QUEUE
  vt_fifo #(
      .WIDTH($bits(tx_desc_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rel_valid_r),
      .o_ready(out_ready),
      .i_data (rel_desc),
      .o_valid(out_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(out_count)
  );

  assign o_desc_valid = out_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> !key_earlier(
      i_stime + STIME_W'(LOOKAHEAD_BYTES), i_head.key
  ))
  else $error("vt_sched: release past the lookahead");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ))
  else $error("vt_sched: descriptor changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_valid_r |-> out_ready)
  else $error("vt_sched: descriptor queue overflow");

  // The row read for a released head is the one last written for its stream
  // and slot.
  pend_t pend_model[QUEUE_DEPTH];
  pend_t pend_expect_r;

  always_ff @(posedge i_clk) begin
    if (i_ins_apply) begin
      pend_model[pend_waddr] <= i_ins_pend;
    end
    if (pend_read) begin
      pend_expect_r <= pend_model[pend_raddr];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_valid_r |-> (rel_pend == pend_expect_r))
  else $error("vt_sched: pending row differs from the one written");
`endif

endmodule
