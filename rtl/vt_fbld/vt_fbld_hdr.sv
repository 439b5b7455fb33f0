// Frame builder header stages: modifier fields and the L3 correction.
module vt_fbld_hdr
  import vt_pkg::*;
  import vt_fbld_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_beat_valid,
    input  beat_t       i_beat,
    input  frame_info_t i_info,
    input  fbld_hdr_t   i_hdr,
    output logic        o_beat_ready,
    output logic        o_beat_valid,
    output beat_t       o_beat,
    output frame_info_t o_info,
    input  logic        i_beat_ready
);

  localparam int STAGES = 8;
  localparam int LAST_STAGE = STAGES - 1;
  localparam int WIDE_W = BEAT_W + 24;  // three bytes below frame byte 0
  localparam int WORDS = BEAT_BYTES / 2;  // 16-bit words of a beat
  localparam int TERM_W = 17;
  localparam int GROUPS = 4;
  localparam int GROUP_W = 21;
  localparam int SUM_W = 23;
  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam int IP6_HDR_BYTES = 40;
  localparam int IP4_PROTO_OFS = 9;
  localparam int IP6_PROTO_OFS = 6;

  // PIPELINE
  logic                        pipe_en;
  logic                        stage_valid_r                                    [   STAGES];
  fbld_beat_t                  stage_r                                          [   STAGES];
  fbld_beat_t                  stage_nxt                                        [   STAGES];

  // MODIFIER STAGE
  logic       [BEAT_BYTES-1:0] byte_ok;
  logic       [    BEAT_W-1:0] bit_ok;
  logic       [    BEAT_W-1:0] field_bits                                       [MOD_COUNT];
  logic       [    BEAT_W-1:0] field_value                                      [MOD_COUNT];
  logic       [    BEAT_W-1:0] mod_data;

  // L3 HEADER AND LENGTHS
  logic                        ip_on;
  logic       [           5:0] ip_byte;
  logic       [           5:0] proto_byte;
  logic       [           7:0] proto;
  logic       [           3:0] ihl;
  logic                        s0_ip_r;
  logic                        s0_v6_r;
  logic                        s0_l4_en_r;
  logic       [           4:0] s0_word_r;
  logic       [    BEAT_W-1:0] s0_orig_r;
  logic       [           3:0] s0_ihl_r;
  logic                        s0_udp_r;
  logic                        s0_tcp_r;
  logic       [          15:0] s0_total_r;
  logic                        s1_ip_r;
  logic                        s1_v6_r;
  logic       [           4:0] s1_word_r;
  logic       [    BEAT_W-1:0] s1_orig_r;
  logic       [           5:0] s1_end_r;  // first word past the IPv4 header
  logic       [           5:0] s1_len_word_r;
  logic       [          15:0] s1_len_r;
  logic                        s1_udp_r;
  logic       [           5:0] s1_udp_word_r;  // frame word, beat 0 or 1
  logic       [          15:0] s1_udp_len_r;
  l4_info_t                    s1_l4_r;
  l4_info_t                    frame_l4_r;
  l4_info_t                    beat_l4;
  logic                        late_udp_r;  // UDP length due in the second beat
  logic       [           4:0] late_word_r;
  logic       [          15:0] late_len_r;
  logic                        late_here;
  logic                        s2_ip_r;
  logic       [           4:0] s2_word_r;
  logic       [    BEAT_W-1:0] s2_orig_r;
  logic       [           5:0] s2_end_r;
  logic       [    BEAT_W-1:0] length_data;

  // CHECKSUM
  logic       [BEAT_BYTES-1:0] s2_byte_ok;
  logic       [    TERM_W-1:0] term                                             [    WORDS];
  logic       [          15:0] not_checksum;
  logic                        s3_ip_r;
  logic       [           4:0] s3_word_r;
  logic       [    TERM_W-1:0] s3_term_r                                        [    WORDS];
  logic       [          15:0] s3_not_checksum_r;
  logic                        s4_ip_r;
  logic       [           4:0] s4_word_r;
  logic       [   GROUP_W-1:0] s4_group_r                                       [   GROUPS];
  logic                        s5_ip_r;
  logic       [           4:0] s5_word_r;
  logic       [     SUM_W-1:0] s5_sum_r;
  logic                        s6_ip_r;
  logic       [           4:0] s6_word_r;
  logic       [          16:0] s6_fold_r;
  logic       [          15:0] fold_final;
  logic       [          15:0] checksum;
  logic       [    BEAT_W-1:0] checksum_data;

  assign pipe_en = !stage_valid_r[LAST_STAGE] || i_beat_ready;
  assign o_beat_ready = pipe_en && i_rst_n;

  // Field value bit i lands in bit i mod 8 of frame byte last - i/8. The
  // value is placed with its bytes reversed in a vector that starts three
  // bytes early, so that a field near byte 0 loses its upper bytes.
  function automatic logic [BEAT_W-1:0] place(input logic [31:0] value, input logic [5:0] last);
    logic [WIDE_W-1:0] wide;
    wide = WIDE_W'({value[7:0], value[15:8], value[23:16], value[31:24]}) << {last, 3'b000};
    return BEAT_W'(wide >> 24);
  endfunction

  // Frame word w is bytes 2w and 2w+1, the first one high.
  function automatic logic [15:0] word_of(input logic [BEAT_W-1:0] data, input int word);
    return {data[16*word+:8], data[16*word+8+:8]};
  endfunction

  function automatic logic [BEAT_W-1:0] word_write(input logic [BEAT_W-1:0] data, input int word,
                                                   input logic [15:0] value,
                                                   input logic [BEAT_BYTES-1:0] keep);
    logic [BEAT_W-1:0] result;
    result = data;
    if (keep[2*word]) begin
      result[16*word+:8] = value[15:8];
    end
    if (keep[2*word+1]) begin
      result[16*word+8+:8] = value[7:0];
    end
    return result;
  endfunction

  // MODIFIER STAGE
  // Later modifiers are applied on top of earlier ones, so the highest number
  // wins a shared bit. Bytes past the frame body are never written.
  assign byte_ok = {BEAT_BYTES{1'b1}} >> (7'(BEAT_BYTES) - i_beat.nbytes);

  always_comb begin
    for (int index = 0; index < BEAT_BYTES; index++) begin
      bit_ok[8*index+:8] = {8{byte_ok[index]}};
    end
  end

  always_comb begin
    mod_data = i_beat.data;
    for (int index = 0; index < MOD_COUNT; index++) begin
      field_bits[index]  = place(i_hdr.mods[index].bits, i_hdr.mods[index].last) & bit_ok;
      field_value[index] = place(i_hdr.mods[index].value, i_hdr.mods[index].last);
      if (i_beat.sop) begin
        mod_data = (mod_data & ~field_bits[index]) | (field_value[index] & field_bits[index]);
      end
    end
  end

  // L3 FIELDS
  // IHL and the protocol come from the frame before the modifiers.
  assign ip_on      = i_beat.sop && i_hdr.ip_en;
  assign ip_byte    = {i_hdr.ip_word, 1'b0};
  assign ihl        = i_beat.data[8*ip_byte+:4];
  assign proto_byte = ip_byte + 6'(i_hdr.ip_v6 ? IP6_PROTO_OFS : IP4_PROTO_OFS);
  assign proto      = i_beat.data[8*proto_byte+:8];

  always_ff @(posedge i_clk) begin
    if (pipe_en) begin
      s0_ip_r    <= ip_on;
      s0_v6_r    <= i_hdr.ip_v6;
      s0_l4_en_r <= i_hdr.l4_en;
      s0_word_r  <= i_hdr.ip_word;
      s0_orig_r  <= i_beat.data;
      s0_ihl_r   <= (ihl < IHL_MIN) ? IHL_MIN : ihl;
      s0_udp_r   <= (proto == PROTO_UDP);
      s0_tcp_r   <= (proto == PROTO_TCP);
      s0_total_r <= 16'(i_info.desc.len) - 16'(FCS_BYTES) - 16'(ip_byte);
    end
  end

  // The transport header follows the IPv4 header, or the fixed IPv6 header.
  always_ff @(posedge i_clk) begin
    logic [HDR_POS_W-1:0] l3_bytes;
    logic [HDR_POS_W-1:0] l4_pos;
    l3_bytes = s0_v6_r ? HDR_POS_W'(IP6_HDR_BYTES) : HDR_POS_W'({s0_ihl_r, 2'b00});
    l4_pos   = HDR_POS_W'({s0_word_r, 1'b0}) + l3_bytes;
    if (pipe_en) begin
      s1_ip_r <= s0_ip_r;
      s1_v6_r <= s0_v6_r;
      s1_word_r <= s0_word_r;
      s1_orig_r <= s0_orig_r;
      s1_end_r <= 6'(s0_word_r) + 6'({s0_ihl_r, 1'b0});
      s1_len_word_r <= 6'(s0_word_r) + (s0_v6_r ? 6'd2 : 6'd1);
      s1_len_r <= s0_v6_r ? s0_total_r - 16'(IP6_HDR_BYTES) : s0_total_r;
      s1_udp_r <= s0_udp_r;
      s1_udp_word_r <= 6'(l4_pos[HDR_POS_W-1:1]) + 6'd2;
      s1_udp_len_r <= s0_total_r - 16'(l3_bytes);
      s1_l4_r.kind   <= !(s0_ip_r && s0_l4_en_r) ? L4_NONE : s0_udp_r ? L4_UDP :
          s0_tcp_r ? L4_TCP : L4_NONE;
      s1_l4_r.v6 <= s0_v6_r;
      s1_l4_r.l3_pos <= HDR_POS_W'({s0_word_r, 1'b0});
      s1_l4_r.l4_pos <= l4_pos;
    end
  end

  // A UDP length past byte 63 is written into the frame's second beat, which
  // reaches this stage after the first one, bubbles aside.
  assign late_here = late_udp_r && stage_valid_r[1] && !stage_r[1].beat.sop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_udp_r <= 1'b0;
    end else if (pipe_en && stage_valid_r[1]) begin
      late_udp_r <= stage_r[1].beat.sop && !stage_r[1].beat.eop && s1_ip_r && s1_udp_r &&
          s1_udp_word_r[5];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_en && stage_valid_r[1] && stage_r[1].beat.sop) begin
      late_word_r <= s1_udp_word_r[4:0];
      late_len_r  <= s1_udp_len_r;
    end
  end

  always_comb begin
    logic [BEAT_BYTES-1:0] keep;
    keep = {BEAT_BYTES{1'b1}} >> (7'(BEAT_BYTES) - stage_r[1].beat.nbytes);
    length_data = stage_r[1].beat.data;
    for (int word = 0; word < WORDS; word++) begin
      if (s1_ip_r && (6'(word) == s1_len_word_r)) begin
        length_data = word_write(length_data, word, s1_len_r, keep);
      end
      if (s1_ip_r && s1_udp_r && (6'(word) == s1_udp_word_r)) begin
        length_data = word_write(length_data, word, s1_udp_len_r, keep);
      end
      if (late_here && (5'(word) == late_word_r)) begin
        length_data = word_write(length_data, word, late_len_r, keep);
      end
    end
  end

  // Every beat of a frame carries the transport notes of its first beat.
  always_ff @(posedge i_clk) begin
    if (pipe_en && stage_valid_r[1] && stage_r[1].beat.sop) begin
      frame_l4_r <= s1_l4_r;
    end
  end

  assign beat_l4 = stage_r[1].beat.sop ? s1_l4_r : frame_l4_r;

  // Only an IPv4 header has a checksum.
  always_ff @(posedge i_clk) begin
    if (pipe_en) begin
      s2_ip_r   <= s1_ip_r && !s1_v6_r;
      s2_word_r <= s1_word_r;
      s2_orig_r <= s1_orig_r;
      s2_end_r  <= s1_end_r;
    end
  end

  // CHECKSUM TERMS
  // A header word that changed adds ~old + new. The checksum word itself and
  // words past the frame body never count.
  assign s2_byte_ok = {BEAT_BYTES{1'b1}} >> (7'(BEAT_BYTES) - stage_r[2].beat.nbytes);

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      logic [15:0] word_old;
      logic [15:0] word_new;
      logic [15:0] word_inverted;
      logic in_header;
      word_old = word_of(s2_orig_r, word);
      word_new = word_of(stage_r[2].beat.data, word);
      word_inverted = ~word_old;
      in_header = (6'(word) >= 6'(s2_word_r)) && (6'(word) < s2_end_r) &&
          (5'(word) != s2_word_r + 5'd5) && s2_byte_ok[2*word+1];
      term[word] = '0;
      if (in_header && (word_old != word_new)) begin
        term[word] = TERM_W'(word_inverted) + TERM_W'(word_new);
      end
    end
    not_checksum = ~word_of(s2_orig_r, 0);
    for (int word = 0; word < WORDS; word++) begin
      if (5'(word) == s2_word_r + 5'd5) begin
        not_checksum = ~word_of(s2_orig_r, word);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_en) begin
      s3_ip_r           <= s2_ip_r;
      s3_word_r         <= s2_word_r;
      s3_term_r         <= term;
      s3_not_checksum_r <= not_checksum;
    end
  end

  // CHECKSUM SUM
  // Eight terms per group, then the groups, then two end-around folds. The
  // folds keep a nonzero sum nonzero, so the one's complement sum is 0x0000
  // only when every operand is zero, and 0xFFFF stands for zero otherwise.
  always_ff @(posedge i_clk) begin
    if (pipe_en) begin
      s4_ip_r   <= s3_ip_r;
      s4_word_r <= s3_word_r;
      for (int group = 0; group < GROUPS; group++) begin
        logic [GROUP_W-1:0] group_sum;
        group_sum = (group == 0) ? GROUP_W'(s3_not_checksum_r) : '0;
        for (int word = 8 * group; word < 8 * group + 8; word++) begin
          group_sum = group_sum + GROUP_W'(s3_term_r[word]);
        end
        s4_group_r[group] <= group_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_en) begin
      s5_ip_r <= s4_ip_r;
      s5_word_r <= s4_word_r;
      s5_sum_r  <= SUM_W'(s4_group_r[0]) + SUM_W'(s4_group_r[1]) + SUM_W'(s4_group_r[2]) +
          SUM_W'(s4_group_r[3]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_en) begin
      s6_ip_r   <= s5_ip_r;
      s6_word_r <= s5_word_r;
      s6_fold_r <= 17'(s5_sum_r[15:0]) + 17'(s5_sum_r[SUM_W-1:16]);
    end
  end

  assign fold_final = s6_fold_r[15:0] + 16'(s6_fold_r[16]);
  assign checksum   = ~fold_final;

  always_comb begin
    checksum_data = stage_r[LAST_STAGE-1].beat.data;
    if (s6_ip_r) begin
      for (int word = 0; word < WORDS; word++) begin
        if (5'(word) == s6_word_r + 5'd5) begin
          checksum_data = word_write(checksum_data, word, checksum, '1);
        end
      end
    end
  end

  // STAGE INPUTS
  always_comb begin
    stage_nxt[0].beat = i_beat;
    stage_nxt[0].beat.data = mod_data;
    stage_nxt[0].info = i_info;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_nxt[stage] = stage_r[stage-1];
    end
    stage_nxt[2].beat.data = length_data;
    stage_nxt[2].info.l4 = beat_l4;
    stage_nxt[LAST_STAGE].beat.data = checksum_data;
  end

  // STAGE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_valid_r[stage] <= 1'b0;
      end
    end else if (pipe_en) begin
      stage_valid_r[0] <= i_beat_valid;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_valid_r[stage] <= stage_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_en) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_r[stage] <= stage_nxt[stage];
      end
    end
  end

  // OUTPUT
  // Every beat of a frame carries the frame's information, because the beat
  // stage holds it from the start of frame.
  assign o_beat_valid = stage_valid_r[LAST_STAGE];
  assign o_beat = stage_r[LAST_STAGE].beat;
  assign o_info = stage_r[LAST_STAGE].info;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ) && $stable(
      o_info
  ))
  else $error("vt_fbld_hdr: beat changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (i_beat.nbytes != '0) && (i_beat.nbytes <= 7'(BEAT_BYTES)))
  else $error("vt_fbld_hdr: byte count out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && ip_on |-> (i_hdr.ip_word <= 5'(IP_OFFSET_MAX / 2)))
  else $error("vt_fbld_hdr: L3 header offset past the corrected range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && i_beat.sop |-> !$isunknown(
      i_hdr.ip_en
  ))
  else $error("vt_fbld_hdr: unknown L3 enable at a start of frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_udp_r && stage_valid_r[1] |-> !stage_r[1].beat.sop)
  else $error("vt_fbld_hdr: second-beat UDP length left over at a start of frame");
`endif

endmodule
