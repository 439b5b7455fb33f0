// Signature inserter: stream, sequence, constant and the partial signature CRC.
module vt_sig_ins
  import vt_pkg::*;
  import vt_crc32_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_beat_valid,
    input  beat_t       i_beat,
    input  frame_info_t i_info,
    output logic        o_beat_ready,
    output logic        o_beat_valid,
    output beat_t       o_beat,
    output frame_info_t o_info,
    input  logic        i_beat_ready,
    output logic        o_nofit
);

  localparam int BEAT_IDX_W = 8;
  localparam int BEAT_OFS_W = 6;
  localparam int BEAT_NB_W = $bits(i_beat.nbytes);
  localparam int SIG_W = 8 * SIG_BYTES;
  localparam int PAIR_BYTES = 2 * BEAT_BYTES;
  localparam int PAIR_W = 2 * BEAT_W;
  localparam logic [LEN_W:0] SIG_END_ROOM = (LEN_W + 1)'(SIG_BYTES + FCS_BYTES);
  localparam logic [SIG_BYTES-1:0] SIG_MASK = '1;

  // The partial CRC is affine in the eight known bytes, so it is evaluated
  // as a constant plus one XOR mask per input bit, built from the package
  // function at elaboration.
  typedef logic [31:0][63:0] part_mat_t;  // row j: input bits feeding bit j

  function automatic part_mat_t sig_part_matrix();
    part_mat_t matrix;
    logic [31:0] column;
    for (int col = 0; col < 64; col++) begin
      column = crc32_sig_part(64'(1) << col) ^ crc32_sig_part('0);
      for (int row = 0; row < 32; row++) begin
        matrix[row][col] = column[row];
      end
    end
    return matrix;
  endfunction

  localparam logic [31:0] SIG_PART_ZERO = crc32_sig_part('0);
  localparam part_mat_t SIG_PART_MAT = sig_part_matrix();

  // INPUT SIDE
  logic                         accept;
  logic        [BEAT_IDX_W-1:0] beat_idx_r;
  logic        [BEAT_IDX_W-1:0] beat_idx;
  logic                         sig_fit;
  logic        [          63:0] sig_known;
  logic        [          31:0] sig_part;
  logic        [     SIG_W-1:0] sig_bytes;
  logic        [    PAIR_W-1:0] pair_data;
  logic        [PAIR_BYTES-1:0] pair_mask;
  logic        [BEAT_IDX_W-1:0] sig_beat;
  logic        [BEAT_BYTES-1:0] write_mask;
  logic        [    BEAT_W-1:0] write_data;
  logic        [    BEAT_W-1:0] beat_data;
  logic                         in_nofit;
  beat_t                        in_beat;
  frame_info_t                  in_info;  // frame information of a start beat

  // OUTPUT AND SKID REGISTERS
  logic                         out_load;
  logic                         out_valid_r;
  logic                         out_nofit_r;
  logic                         skid_valid_r;
  logic                         skid_nofit_r;
  beat_t                        skid_beat_r;
  frame_info_t                  skid_info_r;

  // The ready comes from the skid register alone, so the encoder's ready
  // reaches no output. A beat taken while the output stalls waits in the skid.
  assign o_beat_ready = !skid_valid_r;
  assign accept = i_beat_valid && o_beat_ready;
  assign out_load = !out_valid_r || i_beat_ready;

  // BEAT INDEX
  assign beat_idx = i_beat.sop ? '0 : beat_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_idx_r <= '0;
    end else if (accept) begin
      beat_idx_r <= i_beat.eop ? '0 : beat_idx + 1'b1;
    end
  end

  // FIT RULE
  // sig_pos is never negative here, because the builder turns a negative
  // position into all ones, which fails the rule.
  assign sig_fit = i_info.sig_valid &&
      (({1'b0, i_info.sig_pos} + SIG_END_ROOM) <= {1'b0, i_info.desc.len});

  // SIGNATURE BYTES
  // Bytes 8 to 15 are the stream (16 bits), the sequence and the constant,
  // big-endian. Bytes 0 to 7 and 16 to 19 go out as zeros for the encoder.
  assign sig_known = {
    SIG_MAGIC[7:0],
    SIG_MAGIC[15:8],
    i_info.desc.seq[7:0],
    i_info.desc.seq[15:8],
    i_info.desc.seq[23:16],
    i_info.desc.seq[31:24],
    i_info.desc.stream,
    8'(0)
  };

  always_comb begin
    for (int row = 0; row < 32; row++) begin
      sig_part[row] = SIG_PART_ZERO[row] ^ (^(SIG_PART_MAT[row] & sig_known));
    end
  end

  assign sig_bytes = {32'h0, sig_known, 64'h0};

  // PLACEMENT
  // The signature is shifted into a window of two beats. The lower beat is
  // written in the beat that holds sig_pos and the upper one in the next beat,
  // when the signature straddles them.
  assign sig_beat  = i_info.sig_pos[LEN_W-1:BEAT_OFS_W];
  assign pair_data = PAIR_W'(sig_bytes) << {i_info.sig_pos[BEAT_OFS_W-1:0], 3'b000};
  assign pair_mask = PAIR_BYTES'(SIG_MASK) << i_info.sig_pos[BEAT_OFS_W-1:0];

  always_comb begin
    write_mask = '0;
    write_data = pair_data[BEAT_W-1:0];
    if (sig_fit && (beat_idx == sig_beat)) begin
      write_mask = pair_mask[BEAT_BYTES-1:0];
    end else if (sig_fit && (beat_idx == sig_beat + 1'b1)) begin
      write_mask = pair_mask[PAIR_BYTES-1:BEAT_BYTES];
      write_data = pair_data[PAIR_W-1:BEAT_W];
    end

    for (int index = 0; index < BEAT_BYTES; index++) begin
      beat_data[8*index+:8] = write_mask[index] ? write_data[8*index+:8] : i_beat.data[8*index+:8];
    end
  end

  // INPUT BEAT
  always_comb begin
    in_beat              = i_beat;
    in_beat.data         = beat_data;
    in_info              = i_info;
    in_info.sig_valid    = sig_fit;
    in_info.sig_crc_part = sig_fit ? sig_part : '0;
  end

  assign in_nofit = i_beat.sop && i_info.sig_valid && !sig_fit;

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_nofit_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_r  <= skid_valid_r || accept;
        skid_valid_r <= 1'b0;
      end else if (accept) begin
        skid_valid_r <= 1'b1;
      end
      out_nofit_r <= out_load && (skid_valid_r ? skid_nofit_r : accept && in_nofit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && skid_valid_r) begin
      o_beat <= skid_beat_r;
      o_info <= skid_info_r;
    end else if (out_load && accept) begin
      o_beat <= in_beat;
      if (i_beat.sop) begin
        o_info <= in_info;
      end
    end
  end

  // SKID REGISTER
  // A beat inside a frame shares the information of the beat ahead of it.
  always_ff @(posedge i_clk) begin
    if (accept && !out_load) begin
      skid_beat_r  <= in_beat;
      skid_info_r  <= i_beat.sop ? in_info : o_info;
      skid_nofit_r <= in_nofit;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_nofit = out_nofit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic        in_frame_r;
  logic        out_frame_r;
  frame_info_t in_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r  <= 1'b0;
      out_frame_r <= 1'b0;
    end else begin
      if (accept) begin
        in_frame_r <= !i_beat.eop;
      end
      if (o_beat_valid && i_beat_ready) begin
        out_frame_r <= !o_beat.eop;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && i_beat.sop) begin
      in_info_r <= i_info;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat
  ) && $stable(
      i_info
  ))
  else $error("vt_sig_ins: input beat changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ) && $stable(
      o_info
  ))
  else $error("vt_sig_ins: output beat changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (i_beat.sop == !in_frame_r))
  else $error("vt_sig_ins: input start of frame out of place");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid |-> (o_beat.sop == !out_frame_r))
  else $error("vt_sig_ins: output start of frame out of place");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (i_beat.nbytes != '0) && (i_beat.nbytes <= BEAT_NB_W'(BEAT_BYTES)) &&
      (i_beat.eop || (i_beat.nbytes == BEAT_NB_W'(BEAT_BYTES))))
  else $error("vt_sig_ins: input byte count out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !i_beat.sop |-> (i_info == in_info_r))
  else $error("vt_sig_ins: input frame information changed inside a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid && !o_beat.sop |-> $stable(
      o_info
  ))
  else $error("vt_sig_ins: output frame information changed inside a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_nofit |-> !o_info.sig_valid && o_beat_valid && o_beat.sop)
  else $error("vt_sig_ins: misfit pulse without its frame");

  // Buffer model: the beats taken and not yet sent, oldest first, each with
  // its frame information and misfit flag.
  localparam int HELD_N = 2;

  logic        [1:0] held_count_r;
  logic        [1:0] held_slot;
  logic              held_fresh_r;  // the oldest beat changed at the last edge
  logic              send;
  beat_t             held_beat_r                                               [HELD_N];
  frame_info_t       held_info_r                                               [HELD_N];
  logic              held_nofit_r                                              [HELD_N];
  frame_info_t       held_frame_r;
  frame_info_t       take_info;

  assign send = o_beat_valid && i_beat_ready;
  assign held_slot = held_count_r - 2'(send);
  assign take_info = i_beat.sop ? in_info : held_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_count_r <= '0;
      held_fresh_r <= 1'b0;
    end else begin
      held_count_r <= held_slot + 2'(accept);
      held_fresh_r <= (send && (held_count_r == 2'd2)) || (accept && (held_slot == '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      held_beat_r[0]  <= held_beat_r[1];
      held_info_r[0]  <= held_info_r[1];
      held_nofit_r[0] <= held_nofit_r[1];
    end
    if (accept && (held_slot < 2'(HELD_N))) begin
      held_beat_r[held_slot[0]]  <= in_beat;
      held_info_r[held_slot[0]]  <= take_info;
      held_nofit_r[held_slot[0]] <= in_nofit;
    end
    if (accept && i_beat.sop) begin
      held_frame_r <= in_info;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_count_r <= 2'(HELD_N))
  else $error("vt_sig_ins: beat lost in a full buffer");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_ready == (held_count_r < 2'(HELD_N)))
  else $error("vt_sig_ins: ready not given by the buffer fill");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid == (held_count_r != '0))
  else $error("vt_sig_ins: output valid without a held beat, or a held beat not shown");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid |-> (o_beat == held_beat_r[0]) && (o_info == held_info_r[0]))
  else $error("vt_sig_ins: beat out of order or changed in the buffer");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_nofit == (o_beat_valid && held_fresh_r && held_nofit_r[0]))
  else $error("vt_sig_ins: misfit pulse not on the first cycle of its start beat");
`endif

endmodule
