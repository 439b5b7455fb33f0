// Transport checksum accumulator: partial sum and launch descriptor per frame.
module vt_csum
  import vt_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_beat_valid,
    input  logic         i_beat_ready,  // the encoder's ready
    // The segment ends at L - 4, so the byte count is not needed. The frame
    // information is valid with the sop beat, and the encoder takes the FCS
    // flag and the launch key from it there.
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t        i_beat,
    input  frame_info_t  i_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         o_desc_valid,
    output launch_desc_t o_desc
);

  localparam int BEAT_IDX_W = 8;
  localparam int BEAT_OFS_W = 6;
  localparam int LOCAL_W = 7;  // byte bound inside a beat, 0 to 64
  localparam int POS_W = LEN_W + 1;
  localparam int WORDS = BEAT_BYTES / 2;
  localparam int GROUPS = 4;
  localparam int GROUP_WORDS = WORDS / GROUPS;
  localparam int GROUP_W = 19;
  localparam int BEAT_SUM_W = 21;
  localparam int ACC_W = 32;  // 4,608 words of a maximum frame never carry out
  localparam int SIG_CRC_FIRST = SIG_CRC_SPAN;
  localparam int IP4_ADDR_OFS = 12;
  localparam int IP6_ADDR_OFS = 8;
  localparam int IP4_ADDR_BYTES = 8;
  localparam int IP6_ADDR_BYTES = 32;
  localparam int IP4_PROTO_OFS = 9;
  localparam int IP6_PROTO_OFS = 6;
  localparam int IP4_LEN_OFS = 2;
  localparam int IP6_LEN_OFS = 4;
  localparam int UDP_LEN_OFS = 4;

  // A byte range [lo, hi) of one beat.
  typedef struct packed {
    logic [LOCAL_W-1:0] lo;
    logic [LOCAL_W-1:0] hi;
  } span_t;

  typedef struct packed {
    span_t segment;
    span_t field;
    span_t addr;
  } spans_t;

  // INPUT STAGE
  logic                          taken;
  logic         [BEAT_IDX_W-1:0] beat_idx_r;
  logic         [BEAT_IDX_W-1:0] beat_idx;
  logic                          in_valid_r;
  logic                          in_sop_r;
  logic                          in_eop_r;
  logic         [    BEAT_W-1:0] in_data_r;
  logic         [BEAT_IDX_W-1:0] in_idx_r;
  /* verilator lint_off UNUSEDSIGNAL */
  frame_info_t                   in_info_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // FRAME RULES
  logic         [     POS_W-1:0] body_end;
  logic         [     POS_W-1:0] l4_pos;
  logic         [     POS_W-1:0] field_pos;
  logic         [     POS_W-1:0] addr_lo;
  logic         [     POS_W-1:0] addr_hi;
  logic         [     POS_W-1:0] proto_pos;
  logic         [     POS_W-1:0] l3_len_pos;
  logic         [     POS_W-1:0] udp_len_pos;
  logic         [     POS_W-1:0] sig_lo;
  logic         [     POS_W-1:0] sig_hi;
  logic                          wanted;
  logic                          cut;
  logic                          corrected;
  logic         [          15:0] start_term;
  logic [SIG_LAUNCH_BYTES-1:0] sig_mask;
  launch_desc_t                  frame_desc;
  spans_t                        spans;

  // SUM STAGES
  logic                          s1_valid_r;
  logic                          s1_sop_r;
  logic                          s1_eop_r;
  logic         [    BEAT_W-1:0] s1_data_r;
  spans_t                        s1_spans_r;
  logic         [          15:0] s1_start_r;
  launch_desc_t                  s1_desc_r;
  logic         [    BEAT_W-1:0] masked;
  logic                          s2_valid_r;
  logic                          s2_sop_r;
  logic                          s2_eop_r;
  logic         [   GROUP_W-1:0] s2_group_r                             [GROUPS];
  logic         [          15:0] s2_start_r;
  launch_desc_t                  s2_desc_r;
  logic                          s3_valid_r;
  logic                          s3_sop_r;
  logic                          s3_eop_r;
  logic         [BEAT_SUM_W-1:0] s3_sum_r;
  logic         [          15:0] s3_start_r;
  launch_desc_t                  s3_desc_r;
  logic         [     ACC_W-1:0] acc_r;
  logic         [     ACC_W-1:0] acc_nxt;
  logic                          s4_valid_r;
  logic         [     ACC_W-1:0] s4_total_r;
  launch_desc_t                  s4_desc_r;
  logic         [          16:0] fold_high;
  logic         [          15:0] fold_end;

  // Clamps a frame byte position to the bounds of the beat starting at base.
  function automatic logic [LOCAL_W-1:0] local_bound(input logic [POS_W-1:0] pos,
                                                     input logic [POS_W-1:0] base);
    logic [POS_W-1:0] diff;
    diff = pos - base;
    if (pos <= base) begin
      return '0;
    end else if (diff >= POS_W'(BEAT_BYTES)) begin
      return LOCAL_W'(BEAT_BYTES);
    end
    return diff[LOCAL_W-1:0];
  endfunction

  function automatic span_t local_span(input logic [POS_W-1:0] lo, input logic [POS_W-1:0] hi,
                                       input logic [POS_W-1:0] base);
    span_t span;
    span.lo = local_bound(lo, base);
    span.hi = local_bound(hi, base);
    return span;
  endfunction

  function automatic logic covers(input logic [POS_W-1:0] lo, input logic [POS_W-1:0] hi,
                                  input logic [POS_W-1:0] first, input logic [LOCAL_W-1:0] bytes);
    return (lo < first + POS_W'(bytes)) && (first < hi);
  endfunction

  function automatic logic in_span(input span_t span, input logic [LOCAL_W-1:0] index);
    return (index >= span.lo) && (index < span.hi);
  endfunction

  // INPUT STAGE
  assign taken = i_beat_valid && i_beat_ready;
  assign beat_idx = i_beat.sop ? '0 : beat_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_idx_r <= '0;
      in_valid_r <= 1'b0;
    end else begin
      if (taken) begin
        beat_idx_r <= i_beat.eop ? '0 : beat_idx + 1'b1;
      end
      in_valid_r <= taken;
    end
  end

  always_ff @(posedge i_clk) begin
    if (taken) begin
      in_sop_r  <= i_beat.sop;
      in_eop_r  <= i_beat.eop;
      in_data_r <= i_beat.data;
      in_idx_r  <= beat_idx;
    end
    if (taken && i_beat.sop) begin
      in_info_r <= i_info;
    end
  end

  // FRAME RULES
  // The rules are worked out again for each beat from the frame's
  // information, which is held from its first beat.
  always_comb begin
    logic [POS_W-1:0] l3_pos;
    logic             udp;
    logic             v6;

    udp         = (in_info_r.l4.kind == L4_UDP);
    v6          = in_info_r.l4.v6;
    l3_pos      = POS_W'(in_info_r.l4.l3_pos);
    l4_pos      = POS_W'(in_info_r.l4.l4_pos);
    body_end    = POS_W'(in_info_r.desc.len) - POS_W'(FCS_BYTES);
    field_pos   = l4_pos + POS_W'(udp ? L4_UDP_SUM_OFS : L4_TCP_SUM_OFS);
    addr_lo     = l3_pos + POS_W'(v6 ? IP6_ADDR_OFS : IP4_ADDR_OFS);
    addr_hi     = addr_lo + POS_W'(v6 ? IP6_ADDR_BYTES : IP4_ADDR_BYTES);
    proto_pos   = l3_pos + POS_W'(v6 ? IP6_PROTO_OFS : IP4_PROTO_OFS);
    l3_len_pos  = l3_pos + POS_W'(v6 ? IP6_LEN_OFS : IP4_LEN_OFS);
    udp_len_pos = l4_pos + POS_W'(UDP_LEN_OFS);
    sig_lo      = POS_W'(in_info_r.sig_pos);
    sig_hi      = sig_lo + POS_W'(SIG_BYTES);

    // The signature wins every byte it covers, so a frame whose signature
    // lands on a field that the sum depends on is left uncorrected.
    wanted = (in_info_r.l4.kind != L4_NONE);
    cut = (field_pos + POS_W'(2) > body_end) ||
        (in_info_r.sig_valid && (covers(sig_lo, sig_hi, field_pos, LOCAL_W'(2)) ||
                                 covers(sig_lo, sig_hi, addr_lo, LOCAL_W'(v6 ? IP6_ADDR_BYTES :
                                        IP4_ADDR_BYTES)) ||
                                 covers(sig_lo, sig_hi, proto_pos, LOCAL_W'(1)) ||
                                 covers(sig_lo, sig_hi, l3_len_pos, LOCAL_W'(2)) ||
                                 (udp && covers(sig_lo, sig_hi, udp_len_pos, LOCAL_W'(2)))));
    corrected = wanted && !cut;

    start_term = 16'(udp ? PROTO_UDP : PROTO_TCP) + 16'(body_end - l4_pos);

    for (int index = 0; index < SIG_LAUNCH_BYTES; index++) begin
      logic [POS_W-1:0] byte_pos;
      byte_pos = sig_lo + POS_W'((index < SIG_STAMP_BYTES) ? index :
                                 SIG_CRC_FIRST + index - SIG_STAMP_BYTES);
      sig_mask[index] = corrected && in_info_r.sig_valid && (byte_pos >= l4_pos);
    end

    frame_desc               = '0;
    frame_desc.sig_valid     = in_info_r.sig_valid;
    frame_desc.sig_pos       = in_info_r.sig_pos;
    frame_desc.sig_crc_part  = in_info_r.sig_crc_part;
    frame_desc.csum_kind     = corrected ? in_info_r.l4.kind : L4_NONE;
    frame_desc.csum_pos      = corrected ? field_pos[LEN_W-1:0] : '0;
    frame_desc.csum_sig_mask = sig_mask;
    frame_desc.csum_sig_odd  = corrected && in_info_r.sig_valid && in_info_r.sig_pos[0];
    frame_desc.csum_skip     = wanted && cut;
  end

  // Bytes of this beat in the segment, in the checksum field and in the
  // addresses. An uncorrected frame sums nothing.
  always_comb begin
    logic [POS_W-1:0] base;
    base = POS_W'({in_idx_r, BEAT_OFS_W'(0)});
    spans.segment = local_span(l4_pos, body_end, base);
    spans.field = local_span(field_pos, field_pos + POS_W'(2), base);
    spans.addr = local_span(addr_lo, addr_hi, base);
    if (!corrected) begin
      spans = '0;
    end
  end

  // STAGE 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      s1_sop_r   <= in_sop_r;
      s1_eop_r   <= in_eop_r;
      s1_data_r  <= in_data_r;
      s1_spans_r <= spans;
      s1_start_r <= corrected ? start_term : '0;
      s1_desc_r  <= frame_desc;
    end
  end

  // STAGE 2
  // Frame byte 2w is the high byte of word w, because the transport header
  // starts at an even byte.
  always_comb begin
    for (int index = 0; index < BEAT_BYTES; index++) begin
      logic keep;
      keep = (in_span(s1_spans_r.segment, LOCAL_W'(index)) &&
              !in_span(s1_spans_r.field, LOCAL_W'(index))) ||
          in_span(s1_spans_r.addr, LOCAL_W'(index));
      masked[8*index+:8] = keep ? s1_data_r[8*index+:8] : 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic [GROUP_W-1:0] group_sum;
        group_sum = '0;
        for (int word = GROUP_WORDS * group; word < GROUP_WORDS * (group + 1); word++) begin
          group_sum = group_sum + GROUP_W'({masked[16*word+:8], masked[16*word+8+:8]});
        end
        s2_group_r[group] <= group_sum;
      end
      s2_sop_r   <= s1_sop_r;
      s2_eop_r   <= s1_eop_r;
      s2_start_r <= s1_start_r;
      s2_desc_r  <= s1_desc_r;
    end
  end

  // STAGE 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_sum_r   <= BEAT_SUM_W'(s2_group_r[0]) + BEAT_SUM_W'(s2_group_r[1]) +
          BEAT_SUM_W'(s2_group_r[2]) + BEAT_SUM_W'(s2_group_r[3]);
      s3_sop_r   <= s2_sop_r;
      s3_eop_r   <= s2_eop_r;
      s3_start_r <= s2_start_r;
      s3_desc_r  <= s2_desc_r;
    end
  end

  // FRAME ACCUMULATOR
  // The protocol and length words start the frame's sum.
  assign acc_nxt = (s3_sop_r ? ACC_W'(s3_start_r) : acc_r) + ACC_W'(s3_sum_r);

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      acc_r <= acc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r && s3_eop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r && s3_eop_r) begin
      s4_total_r <= acc_nxt;
      s4_desc_r  <= s3_desc_r;
    end
  end

  // FOLD
  // Two end-around folds keep a nonzero sum nonzero.
  assign fold_high = 17'(s4_total_r[15:0]) + 17'(s4_total_r[ACC_W-1:16]);
  assign fold_end  = fold_high[15:0] + 16'(fold_high[16]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_desc_valid <= 1'b0;
    end else begin
      o_desc_valid <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      o_desc           <= s4_desc_r;
      o_desc.csum_part <= fold_end;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (taken) begin
      in_frame_r <= !i_beat.eop;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken |-> (i_beat.sop == !in_frame_r))
  else $error("vt_csum: start of frame out of place");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken && i_beat.sop && (i_info.l4.kind != L4_NONE) |->
      !i_info.l4.l3_pos[0] && !i_info.l4.l4_pos[0])
  else $error("vt_csum: header at an odd byte");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken && i_beat.sop |-> (i_info.l4.kind != 2'd3))
  else $error("vt_csum: unknown transport kind");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid |-> ((o_desc.csum_kind != L4_NONE) || (o_desc.csum_sig_mask == '0)))
  else $error("vt_csum: launch bytes selected for a frame without a sum");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid |-> !((o_desc.csum_kind != L4_NONE) && o_desc.csum_skip))
  else $error("vt_csum: frame both corrected and counted");
`endif

endmodule
