// Proof that the UDP length pair of mutation row 41 equals the original wherever it is read.
module fbld_late_pair_check
  import vt_pkg::*;
  import vt_fbld_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_beat_valid,
    input beat_t       i_beat_free,
    input frame_info_t i_info_free,
    input fbld_hdr_t   i_hdr_free,
    input logic        i_beat_ready
);
  // INPUT ENVIRONMENT
  // A bubble after a taken beat repeats that beat, as the beat stage holds it.
  reg          started = 1'b0;
  reg          seen_r = 1'b0;
  beat_t       held_beat_r;
  frame_info_t held_info_r;
  fbld_hdr_t   held_hdr_r;
  beat_t       beat;
  frame_info_t info;
  fbld_hdr_t   hdr;

  assign beat = (i_beat_valid || !seen_r) ? i_beat_free : held_beat_r;
  assign info = (i_beat_valid || !seen_r) ? i_info_free : held_info_r;
  assign hdr  = (i_beat_valid || !seen_r) ? i_hdr_free : held_hdr_r;

  logic        gold_ready, mut_ready, gold_valid, mut_valid;
  beat_t       gold_beat, mut_beat;
  frame_info_t gold_info, mut_info;

  vt_fbld_hdr u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .i_beat      (beat),
      .i_info      (info),
      .i_hdr       (hdr),
      .o_beat_ready(gold_ready),
      .o_beat_valid(gold_valid),
      .o_beat      (gold_beat),
      .o_info      (gold_info),
      .i_beat_ready(i_beat_ready)
  );

  vt_fbld_hdr_mutant u_mut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .i_beat      (beat),
      .i_info      (info),
      .i_hdr       (hdr),
      .o_beat_ready(mut_ready),
      .o_beat_valid(mut_valid),
      .o_beat      (mut_beat),
      .o_info      (mut_info),
      .i_beat_ready(i_beat_ready)
  );

  always @(posedge i_clk) begin
    started <= 1'b1;
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (i_beat_valid && gold_ready) begin
      seen_r      <= 1'b1;
      held_beat_r <= beat;
      held_info_r <= info;
      held_hdr_r  <= hdr;
    end
  end

  // STAGE 0 AND 1 VALUES OF THE HELD BEAT
  logic [5:0] ip_byte;
  logic [3:0] ihl_raw;
  logic [3:0] held_ihl;
  logic [15:0] held_total;
  logic [HDR_POS_W-1:0] held_l3;
  logic [HDR_POS_W-1:0] held_l4;
  logic [4:0] held_udp_word;
  logic [15:0] held_udp_len;
  logic [HDR_POS_W-1:0] s0_l3;
  logic [HDR_POS_W-1:0] s0_l4;
  logic [4:0] s0_udp_word;
  logic [15:0] s0_udp_len;

  assign ip_byte = {held_hdr_r.ip_word, 1'b0};
  assign ihl_raw = held_beat_r.data[8*ip_byte+:4];
  assign held_ihl = (ihl_raw < 4'd5) ? 4'd5 : ihl_raw;
  assign held_total = 16'(held_info_r.desc.len) - 16'(FCS_BYTES) - 16'(ip_byte);
  assign held_l3 = held_hdr_r.ip_v6 ? HDR_POS_W'(40) : HDR_POS_W'({held_ihl, 2'b00});
  assign held_l4 = HDR_POS_W'({held_hdr_r.ip_word, 1'b0}) + held_l3;
  assign held_udp_word = 5'(6'(held_l4[HDR_POS_W-1:1]) + 6'd2);
  assign held_udp_len = held_total - 16'(held_l3);

  assign s0_l3 = u_gold.s0_v6_r ? HDR_POS_W'(40) : HDR_POS_W'({u_gold.s0_ihl_r, 2'b00});
  assign s0_l4 = HDR_POS_W'({u_gold.s0_word_r, 1'b0}) + s0_l3;
  assign s0_udp_word = 5'(6'(s0_l4[HDR_POS_W-1:1]) + 6'd2);
  assign s0_udp_len = u_gold.s0_total_r - 16'(s0_l3);

  // CHECKS
  logic v0, v1, sop1, late;
  assign v0 = u_gold.stage_valid_r[0];
  assign v1 = u_gold.stage_valid_r[1];
  assign sop1 = u_gold.stage_r[1].beat.sop;
  assign late = u_gold.late_udp_r;

  always @* begin
    if (!started) assume (!i_rst_n);
    if (started) begin
      // registers of the write enables and the written values
      assert (u_mut.stage_valid_r == u_gold.stage_valid_r);
      assert (u_mut.stage_r[0].beat.sop == u_gold.stage_r[0].beat.sop &&
              u_mut.stage_r[1].beat.sop == u_gold.stage_r[1].beat.sop);
      assert (u_mut.s0_v6_r == u_gold.s0_v6_r && u_mut.s0_word_r == u_gold.s0_word_r &&
              u_mut.s0_ihl_r == u_gold.s0_ihl_r && u_mut.s0_total_r == u_gold.s0_total_r);
      assert (u_mut.s1_udp_word_r == u_gold.s1_udp_word_r &&
              u_mut.s1_udp_len_r == u_gold.s1_udp_len_r);

      // the pair is read only where late_here holds
      assert (!u_gold.late_here || (u_mut.late_word_r == u_gold.late_word_r &&
              u_mut.late_len_r == u_gold.late_len_r));

      // the late pair agrees while it is due, a start of frame stalled in stage 1 aside
      assert (!late || (v1 && sop1) ||
              (u_mut.late_word_r == u_gold.late_word_r && u_mut.late_len_r == u_gold.late_len_r));

      // stage 0 and 1 follow the last taken beat
      assert (!late || seen_r);
      assert (!(v0 || v1) || seen_r);
      assert (!seen_r || (u_gold.s0_v6_r == held_hdr_r.ip_v6 &&
              u_gold.s0_word_r == held_hdr_r.ip_word && u_gold.s0_ihl_r == held_ihl &&
              u_gold.s0_total_r == held_total));
      assert (!seen_r || v0 || (u_gold.s1_udp_word_r[4:0] == held_udp_word &&
              u_gold.s1_udp_len_r == held_udp_len));

      // a bubble between the first and second beat carries the late pair
      assert (!late || v1 || (u_gold.s1_udp_word_r[4:0] == u_gold.late_word_r &&
              u_gold.s1_udp_len_r == u_gold.late_len_r));
      assert (!late || v1 || v0 || (s0_udp_word == u_gold.late_word_r &&
              s0_udp_len == u_gold.late_len_r));
      assert (!late || v1 || v0 || (held_udp_word == u_gold.late_word_r &&
              held_udp_len == u_gold.late_len_r));
    end
  end
endmodule
