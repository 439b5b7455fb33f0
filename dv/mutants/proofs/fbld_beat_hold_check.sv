// Proof that the beat stage holds the last beat taken while no beat is valid.
module fbld_beat_hold_check
  import vt_pkg::*;
  import vt_fbld_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_frame_valid,
    input fbld_frame_t i_frame,
    input fbld_hdr_t   i_frame_hdr,
    input win_req_t    i_tpl_win_req,
    input logic        i_beat_ready
);
  logic        frame_ready;
  win_rsp_t    win_rsp;
  logic        beat_valid;
  beat_t       beat;
  frame_info_t info;
  fbld_hdr_t   hdr;

  vt_fbld_beat u_beat (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_valid(i_frame_valid),
      .i_frame      (i_frame),
      .i_frame_hdr  (i_frame_hdr),
      .o_frame_ready(frame_ready),
      .i_tpl_win_req(i_tpl_win_req),
      .o_tpl_win_rsp(win_rsp),
      .o_beat_valid (beat_valid),
      .o_beat       (beat),
      .o_info       (info),
      .o_hdr        (hdr),
      .i_beat_ready (i_beat_ready)
  );

  // LAST BEAT TAKEN SINCE RESET
  reg          started = 1'b0;
  reg          seen_r = 1'b0;
  beat_t       held_beat_r;
  frame_info_t held_info_r;
  fbld_hdr_t   held_hdr_r;

  always @(posedge i_clk) begin
    started <= 1'b1;
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (beat_valid && i_beat_ready) begin
      seen_r      <= 1'b1;
      held_beat_r <= beat;
      held_info_r <= info;
      held_hdr_r  <= hdr;
    end
  end

  always @* begin
    if (!started) assume (!i_rst_n);
    if (started && seen_r && !beat_valid) begin
      assert (beat == held_beat_r && info == held_info_r && hdr == held_hdr_r);
    end
  end
endmodule
