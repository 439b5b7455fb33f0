// Frame builder back end: template memory, payload fill and beat output.
module vt_fbld_beat
  import vt_pkg::*;
  import vt_fbld_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_frame_valid,
    input  fbld_frame_t i_frame,
    input  fbld_hdr_t   i_frame_hdr,
    output logic        o_frame_ready,
    input  win_req_t    i_tpl_win_req,
    output win_rsp_t    o_tpl_win_rsp,
    output logic        o_beat_valid,
    output beat_t       o_beat,
    output frame_info_t o_info,
    output fbld_hdr_t   o_hdr,
    input  logic        i_beat_ready
);

  localparam prbs_mat_t PRBS_BEAT_STEP = prbs_step_matrix(BEAT_W);
  localparam prbs_out_mat_t PRBS_BEAT_OUT = prbs_out_matrix();
  localparam logic [BEAT_BYTES-1:0] ALL_BYTES = '1;

  // PIPELINE CONTROL
  logic                         pipe_en;
  logic                         beat_go;
  logic                         beat_last;

  // HOST WINDOW
  logic                         win_issue;
  logic                         win_busy_r;
  logic                         win_read_r;
  logic                         win_write_r;
  logic        [TPL_LANE_W-1:0] win_lane_r;
  logic                         win_ack_r;
  logic        [          31:0] win_rdata_r;
  logic        [ TPL_ROW_W-1:0] win_row;
  logic        [TPL_LANE_W-1:0] win_lane;

  // BEAT SEQUENCER
  logic        [BEAT_IDX_W-1:0] beat_idx_r;
  logic        [BEAT_IDX_W-1:0] beat_idx_nxt;
  logic        [    PRBS_W-1:0] prbs_r;
  logic        [    PRBS_W-1:0] prbs_beat;
  logic                         tpl_read;
  logic        [ TPL_ROW_W-1:0] tpl_row;
  logic        [BEAT_BYTES-1:0] tpl_mask;
  logic        [BEAT_BYTES-1:0] end_mask;

  // TEMPLATE MEMORY
  logic        [ TPL_LANES-1:0] lane_en;
  logic        [ TPL_ROW_W-1:0] ram_addr;
  logic        [          31:0] lane_rdata    [TPL_LANES];
  logic        [    BEAT_W-1:0] ram_rdata;
  logic                         tpl_fresh_r;
  logic        [    BEAT_W-1:0] tpl_hold_r;
  logic        [    BEAT_W-1:0] tpl_data;

  // BEAT STAGE
  logic                         s1_valid_r;
  logic                         s1_sop_r;
  logic                         s1_eop_r;
  logic        [ BEAT_NB_W-1:0] s1_nbytes_r;
  logic        [           1:0] s1_phase_r;
  logic        [BEAT_BYTES-1:0] s1_tpl_mask_r;
  logic        [BEAT_BYTES-1:0] s1_end_mask_r;
  logic                         s1_prbs_r;
  logic        [    PRBS_W-1:0] s1_state_r;
  frame_info_t                  s1_info_r;
  fbld_hdr_t                    s1_hdr_r;
  logic        [    BEAT_W-1:0] beat_data;

  // OUTPUT STAGE
  logic                         out_valid_r;

  assign pipe_en   = !out_valid_r || i_beat_ready;

  // HOST WINDOW
  // A host access takes the memory for one cycle and the beat sequencer
  // waits. The answer is registered, two cycles after the access.
  assign win_issue = i_tpl_win_req.valid && !win_busy_r && i_rst_n;
  assign win_row   = i_tpl_win_req.addr[BEAT_OFS_W+:TPL_ROW_W];
  assign win_lane  = i_tpl_win_req.addr[2+:TPL_LANE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_busy_r  <= 1'b0;
      win_read_r  <= 1'b0;
      win_write_r <= 1'b0;
      win_ack_r   <= 1'b0;
    end else begin
      if (win_issue) begin
        win_busy_r <= 1'b1;
      end else if (win_ack_r) begin
        win_busy_r <= 1'b0;
      end
      win_read_r  <= win_issue && !i_tpl_win_req.we;
      win_write_r <= win_issue && i_tpl_win_req.we;
      win_ack_r   <= win_read_r || win_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_issue) begin
      win_lane_r <= win_lane;
    end
    if (win_read_r) begin
      win_rdata_r <= lane_rdata[win_lane_r];
    end else if (win_write_r) begin
      win_rdata_r <= '0;
    end
  end

  always_comb begin
    o_tpl_win_rsp.ack   = win_ack_r;
    o_tpl_win_rsp.err   = 1'b0;
    o_tpl_win_rsp.rdata = win_rdata_r;
  end

  // BEAT SEQUENCER
  assign beat_go = pipe_en && i_frame_valid && !win_issue;
  assign beat_last = (beat_idx_r == i_frame.last_beat);
  assign o_frame_ready = pipe_en && !win_issue && beat_last;

  always_comb begin
    beat_idx_nxt = beat_idx_r;
    if (beat_go) begin
      beat_idx_nxt = beat_last ? '0 : beat_idx_r + 1'b1;
    end
  end

  // The queued PRBS state belongs to the beat that holds the first payload
  // byte. Later beats step on from the previous one.
  assign prbs_beat = (beat_idx_r == i_frame.tpl_beats) ? i_frame.prbs_state : prbs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_idx_r <= '0;
    end else begin
      beat_idx_r <= beat_idx_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      prbs_r <= prbs_apply(PRBS_BEAT_STEP, prbs_beat);
    end
  end

  // BYTE MASKS
  always_comb begin
    tpl_read = 1'b0;
    tpl_mask = '0;
    if (beat_idx_r < i_frame.tpl_beats) begin
      tpl_read = beat_go;
      tpl_mask = ALL_BYTES;
    end else if (beat_idx_r == i_frame.tpl_beats) begin
      tpl_read = beat_go && (i_frame.tpl_tail != '0);
      tpl_mask = ~(ALL_BYTES << i_frame.tpl_tail);
    end

    end_mask = ALL_BYTES;
    if (beat_last) begin
      end_mask = ALL_BYTES >> (BEAT_NB_W'(BEAT_BYTES) - i_frame.last_bytes);
    end
  end

  assign tpl_row  = i_frame.tpl_base + TPL_ROW_W'(beat_idx_r);

  // TEMPLATE MEMORY
  assign ram_addr = win_issue ? win_row : tpl_row;

  for (genvar lane = 0; lane < TPL_LANES; lane++) begin : g_lane
    assign lane_en[lane] = tpl_read || (win_issue && (win_lane == TPL_LANE_W'(lane)));

    vt_ram_1p #(
        .WIDTH(32),
        .DEPTH(TPL_ROWS)
    ) u_lane (
        .i_clk  (i_clk),
        .i_en   (lane_en[lane]),
        .i_we   (win_issue && i_tpl_win_req.we),
        .i_addr (ram_addr),
        .i_wdata(i_tpl_win_req.wdata),
        .o_rdata(lane_rdata[lane])
    );

    assign ram_rdata[32*lane+:32] = lane_rdata[lane];
  end

  // Read data is only valid in the cycle after the read, so it is kept in
  // case the beat is held there by backpressure.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tpl_fresh_r <= 1'b0;
    end else begin
      tpl_fresh_r <= tpl_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tpl_fresh_r) begin
      tpl_hold_r <= ram_rdata;
    end
  end

  assign tpl_data = tpl_fresh_r ? ram_rdata : tpl_hold_r;

  // BEAT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (pipe_en) begin
      s1_valid_r <= beat_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      s1_sop_r      <= (beat_idx_r == '0);
      s1_eop_r      <= beat_last;
      s1_nbytes_r   <= beat_last ? i_frame.last_bytes : BEAT_NB_W'(BEAT_BYTES);
      s1_phase_r    <= beat_idx_r[1:0];
      s1_tpl_mask_r <= tpl_mask;
      s1_end_mask_r <= end_mask;
      s1_prbs_r     <= i_frame.prbs;
      s1_state_r    <= prbs_beat;
      s1_info_r     <= i_frame.info;
      s1_hdr_r      <= i_frame_hdr;
    end
  end

  // BYTE SELECT
  // Frame byte 64k+j of the incrementing payload is {k[1:0], j}.
  always_comb begin
    for (int index = 0; index < BEAT_BYTES; index++) begin
      logic [7:0] payload;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        payload[bit_index] = ^(PRBS_BEAT_OUT[8*index+bit_index] & s1_state_r);
      end
      if (!s1_prbs_r) begin
        payload = {s1_phase_r, 6'(index)};
      end
      if (!s1_end_mask_r[index]) begin
        beat_data[8*index+:8] = 8'h00;
      end else if (s1_tpl_mask_r[index]) begin
        beat_data[8*index+:8] = tpl_data[8*index+:8];
      end else begin
        beat_data[8*index+:8] = payload;
      end
    end
  end

  // OUTPUT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (pipe_en) begin
      out_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_en && s1_valid_r) begin
      o_beat.data   <= beat_data;
      o_beat.sop    <= s1_sop_r;
      o_beat.eop    <= s1_eop_r;
      o_beat.nbytes <= s1_nbytes_r;
      if (s1_sop_r) begin
        o_info <= s1_info_r;
        o_hdr  <= s1_hdr_r;
      end
    end
  end

  assign o_beat_valid = out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic out_in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_in_frame_r <= 1'b0;
    end else if (o_beat_valid && i_beat_ready) begin
      out_in_frame_r <= !o_beat.eop;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ) && $stable(
      o_info
  ))
  else $error("vt_fbld_beat: beat changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid |-> (o_beat.sop == !out_in_frame_r))
  else $error("vt_fbld_beat: start of frame out of place");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid && !o_beat.sop |-> $stable(
      o_info
  ))
  else $error("vt_fbld_beat: frame information changed inside a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid |-> (o_beat.nbytes != '0) && (o_beat.nbytes <= BEAT_NB_W'(BEAT_BYTES)) &&
      (o_beat.eop || (o_beat.nbytes == BEAT_NB_W'(BEAT_BYTES))))
  else $error("vt_fbld_beat: byte count out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_tpl_win_req.valid && !o_tpl_win_rsp.ack |=> i_tpl_win_req.valid &&
      $stable(
      i_tpl_win_req
  ))
  else $error("vt_fbld_beat: window request changed before its answer");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_issue |=> !win_issue ##1 o_tpl_win_rsp.ack)
  else $error("vt_fbld_beat: window answer not two cycles after the access");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tpl_win_rsp.ack |=> !o_tpl_win_rsp.ack)
  else $error("vt_fbld_beat: window answer longer than one cycle");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tpl_win_req.valid |-> (int'(i_tpl_win_req.addr) < TPL_WIN_BYTES))
  else $error("vt_fbld_beat: window address past the template memory");
`endif

endmodule
