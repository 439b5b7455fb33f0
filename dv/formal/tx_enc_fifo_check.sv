// Formal harness of the transmit FIFO: halves and frame details leave in order, no queue overflows.
module tx_enc_fifo_check
  import vt_pkg::*;
  import vt_tx_enc_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_beat_valid,
    input beat_t              i_beat,
    input frame_info_t        i_info,
    input logic         [1:0] i_half_pop,
    input logic               i_info_pop,
    input logic               i_desc_valid,
    input launch_desc_t       i_desc,
    input logic               i_pick         // tracks the beat accepted in this cycle
);

  localparam int OUT_W = 12;
  localparam int DESC_PTR_W = $clog2(LAUNCH_DESC_N);
  localparam logic [BEAT_W-1:0] DATA_MASK = ~{{(HALF_W - 2) {1'b0}}, 2'b11, {(HALF_W - 2) {1'b0}}, 2'b11};

  logic                     o_beat_ready;
  logic        [       4:0] o_half_count;
  logic        [HALF_W-1:0] o_half_first;
  logic        [HALF_W-1:0] o_half_second;
  logic                     o_info_valid;
  enc_info_t                o_info;
  logic        [  NS_W-1:0] o_info_ns_prev;
  logic                     o_frame_ready;
  frame_desc_t              o_desc;

  vt_tx_enc_fifo u_fifo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (i_beat_valid),
      .i_beat        (i_beat),
      .i_info        (i_info),
      .o_beat_ready  (o_beat_ready),
      .o_half_count  (o_half_count),
      .o_half_first  (o_half_first),
      .o_half_second (o_half_second),
      .i_half_pop    (i_half_pop),
      .o_info_valid  (o_info_valid),
      .o_info        (o_info),
      .o_info_ns_prev(o_info_ns_prev),
      .i_info_pop    (i_info_pop),
      .o_frame_ready (o_frame_ready),
      .i_desc_valid  (i_desc_valid),
      .i_desc        (i_desc),
      .o_desc        (o_desc)
  );

  // RESET IN THE FIRST CYCLE
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // SENDER AND LAUNCH STAGE
  logic                    accept;
  logic                    in_frame_r;
  logic                    stalled_r;
  beat_t                   stalled_beat_r;
  frame_info_t             stalled_info_r;

  frame_info_t             info_kept;
  logic        [OUT_W-1:0] desc_owed_r;  // frames ended and not yet described

  assign accept = i_beat_valid && o_beat_ready;

  always_comb begin
    info_kept = '0;
    info_kept.desc.key[3:0] = i_info.desc.key[3:0];
  end

  always_ff @(posedge i_clk) begin
    stalled_r      <= i_rst_n && i_beat_valid && !o_beat_ready;
    stalled_beat_r <= i_beat;
    stalled_info_r <= i_info;
    if (!i_rst_n) begin
      in_frame_r  <= 1'b0;
      desc_owed_r <= '0;
    end else begin
      if (accept) begin
        in_frame_r <= !i_beat.eop;
      end
      desc_owed_r <= desc_owed_r + OUT_W'(accept && i_beat.eop) - OUT_W'(i_desc_valid);
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_beat_valid) begin
      assume (i_beat.sop == !in_frame_r);
      assume ((i_beat.nbytes != '0) && (i_beat.nbytes <= 7'(BEAT_BYTES)));
      assume (i_beat.eop || (i_beat.nbytes == 7'(BEAT_BYTES)));
    end
    if (stalled_r) begin
      assume (i_beat_valid && (i_beat == stalled_beat_r) && (i_info == stalled_info_r));
    end
    // Two bits per half and a few key bits are enough to tell entries apart.
    assume ((i_beat.data & DATA_MASK) == '0);
    assume (i_info == info_kept);
    assume (5'(i_half_pop) <= o_half_count);
    if (i_info_pop) begin
      assume (o_info_valid && o_frame_ready);
    end
    if (!i_rst_n) begin
      assume (!i_info_pop && (i_half_pop == '0) && !i_desc_valid);
    end
    // A descriptor follows its frame's last beat by at least one cycle.
    if (i_desc_valid) begin
      assume (desc_owed_r != '0);
    end
  end

  // TRACKED BEAT
  // Its low half sits position_r halves behind the head of the half queue,
  // counting halves still inside the FIFO, and its frame frame_r frames behind
  // the head of the frame details.
  logic        [ OUT_W-1:0] halves_out_r;  // halves accepted and not popped
  logic        [ OUT_W-1:0] frames_out_r;  // frames accepted and not launched
  logic        [       1:0] beat_halves;
  logic                     tracking_r;
  logic                     two_r;
  logic                     frame_r;
  logic signed [ OUT_W-1:0] position_r;
  logic signed [ OUT_W-1:0] frame_pos_r;
  logic        [HALF_W-1:0] low_r;
  logic        [HALF_W-1:0] high_r;
  stime_t                   key_r;

  assign beat_halves = (i_beat.nbytes > 7'(HALF_BYTES)) ? 2'd2 : 2'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halves_out_r <= '0;
      frames_out_r <= '0;
      tracking_r   <= 1'b0;
    end else begin
      halves_out_r <= halves_out_r + (accept ? OUT_W'(beat_halves) : '0) - OUT_W'(i_half_pop);
      frames_out_r <= frames_out_r + OUT_W'(accept && i_beat.sop) - OUT_W'(i_info_pop);
      if (!tracking_r) begin
        tracking_r  <= accept && i_pick;
        two_r       <= (beat_halves == 2'd2);
        frame_r     <= i_beat.sop;
        position_r  <= $signed(halves_out_r - OUT_W'(i_half_pop));
        frame_pos_r <= $signed(frames_out_r - OUT_W'(i_info_pop));
        low_r       <= i_beat.data[HALF_W-1:0];
        high_r      <= i_beat.data[BEAT_W-1:HALF_W];
        key_r       <= i_info.desc.key;
      end else begin
        position_r  <= position_r - OUT_W'(i_half_pop);
        frame_pos_r <= frame_pos_r - OUT_W'(i_info_pop);
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
`ifdef CHECK_ORDER
      // halves in order and intact
      if (tracking_r && (position_r == 0) && (o_half_count != '0)) begin
        assert (o_half_first == low_r);
      end
      if (tracking_r && (position_r == 1) && (o_half_count > 5'd1)) begin
        assert (o_half_second == low_r);
      end
      if (tracking_r && two_r && (position_r == 0) && (o_half_count > 5'd1)) begin
        assert (o_half_second == high_r);
      end
      if (tracking_r && two_r && (position_r == -1) && (o_half_count != '0)) begin
        assert (o_half_first == high_r);
      end

      // frame details in order
      if (tracking_r && frame_r && (frame_pos_r == 0) && i_info_pop) begin
        assert (o_info.key == key_r);
      end
`endif

      // no overflow or underflow
      if (accept) begin
        assert (u_fifo.stage_cnt_r < 2'd2);
        assert (32'(ROW_PTR_W'(u_fifo.accept_ptr_r - u_fifo.read_ptr_r)) < ROW_N);
      end
      assert (32'(u_fifo.half_count_r) + 32'(u_fifo.push_halves) <= HALF_QUEUE_N);
      if (u_fifo.read2_valid_r && u_fifo.read2_row_r.meta.sop) begin
        assert (u_fifo.info_push_ready);
      end
      if (i_desc_valid) begin
        assert (32'(u_fifo.desc_count) < LAUNCH_DESC_N);
      end

      // pointer and credit invariants
      assert (u_fifo.stage_cnt_r <= 2'd2);
      assert (ROW_PTR_W'(u_fifo.accept_ptr_r - u_fifo.commit_ptr_r) == ROW_PTR_W'(u_fifo.stage_cnt_r));
      assert (32'(ROW_PTR_W'(u_fifo.commit_ptr_r - u_fifo.read_ptr_r)) <= ROW_N);
      assert (u_fifo.ready_r == ((32'(ROW_PTR_W'(u_fifo.accept_ptr_r - u_fifo.read_ptr_r)) < ROW_N) &&
                                 (u_fifo.stage_cnt_r < 2'd2) &&
                                 (u_fifo.in_frame_r || (32'(u_fifo.frames_r) < LAUNCH_DESC_N))));
      assert (u_fifo.in_frame_r == in_frame_r);
      assert (32'(u_fifo.frames_r) <= LAUNCH_DESC_N);
      assert (32'(u_fifo.desc_count) <= LAUNCH_DESC_N);
      assert (32'(u_fifo.desc_count) + 32'(desc_owed_r) + 32'(in_frame_r) == 32'(u_fifo.frames_r));
      assert (32'(u_fifo.u_desc_queue.far_count_r) <= LAUNCH_DESC_N);
      assert (DESC_PTR_W'(u_fifo.u_desc_queue.far_wr_ptr_r - u_fifo.u_desc_queue.far_rd_ptr_r) ==
              DESC_PTR_W'(u_fifo.u_desc_queue.far_count_r));
      assert (32'(u_fifo.u_desc_queue.near_count) + 32'(u_fifo.u_desc_queue.read_r) <= 4);
      assert (32'(u_fifo.half_count_r) + 32'(u_fifo.in_flight) <= HALF_QUEUE_N);
      assert (32'(u_fifo.info_count) + 32'(u_fifo.read1_valid_r) + 32'(u_fifo.read2_valid_r) <=
              INFO_QUEUE_N);
    end
  end

endmodule
