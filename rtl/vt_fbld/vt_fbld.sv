// Frame builder: template read, payload fill and 512-bit frame beats.
module vt_fbld
  import vt_pkg::*;
  import vt_fbld_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_desc_valid,
    input  tx_desc_t    i_desc,
    output logic        o_desc_ready,
    output tbl_req_t    o_tbl_req,
    input  tbl_rsp_t    i_tbl_rsp,
    output logic        o_cfg_done_valid,
    output logic        o_cfg_done_bank,
    input  win_req_t    i_tpl_win_req,
    output win_rsp_t    o_tpl_win_rsp,
    output logic        o_beat_valid,
    output beat_t       o_beat,
    output frame_info_t o_info,
    input  logic        i_beat_ready
);

  logic        frame_valid;
  logic        beat_valid;
  logic        beat_ready;
  beat_t       beat;
  frame_info_t info;
  fbld_hdr_t   hdr;
  logic        frame_ready;
  fbld_frame_t frame;
  fbld_hdr_t   frame_hdr;

  vt_fbld_cfg u_cfg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_desc_valid    (i_desc_valid),
      .i_desc          (i_desc),
      .o_desc_ready    (o_desc_ready),
      .o_tbl_req       (o_tbl_req),
      .i_tbl_rsp       (i_tbl_rsp),
      .o_cfg_done_valid(o_cfg_done_valid),
      .o_cfg_done_bank (o_cfg_done_bank),
      .o_frame_valid   (frame_valid),
      .o_frame         (frame),
      .o_frame_hdr     (frame_hdr),
      .i_frame_ready   (frame_ready)
  );

  vt_fbld_beat u_beat (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_valid(frame_valid),
      .i_frame      (frame),
      .i_frame_hdr  (frame_hdr),
      .o_frame_ready(frame_ready),
      .i_tpl_win_req(i_tpl_win_req),
      .o_tpl_win_rsp(o_tpl_win_rsp),
      .o_beat_valid (beat_valid),
      .o_beat       (beat),
      .o_info       (info),
      .o_hdr        (hdr),
      .i_beat_ready (beat_ready)
  );

  vt_fbld_hdr u_hdr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(beat_valid),
      .i_beat      (beat),
      .i_info      (info),
      .i_hdr       (hdr),
      .o_beat_ready(beat_ready),
      .o_beat_valid(o_beat_valid),
      .o_beat      (o_beat),
      .o_info      (o_info),
      .i_beat_ready(i_beat_ready)
  );

endmodule
