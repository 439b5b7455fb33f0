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
  logic                  accept;
  logic [BEAT_IDX_W-1:0] beat_idx_r;
  logic [BEAT_IDX_W-1:0] beat_idx;
  logic                  sig_fit;
  logic [          63:0] sig_known;
  logic [          31:0] sig_part;
  logic [     SIG_W-1:0] sig_bytes;
  logic [    PAIR_W-1:0] pair_data;
  logic [PAIR_BYTES-1:0] pair_mask;
  logic [BEAT_IDX_W-1:0] sig_beat;
  logic [BEAT_BYTES-1:0] write_mask;
  logic [    BEAT_W-1:0] write_data;
  logic [    BEAT_W-1:0] beat_data;

  // OUTPUT SIDE
  logic                  out_valid_r;
  logic                  nofit_r;

  assign o_beat_ready = (!out_valid_r || i_beat_ready) && i_rst_n;
  assign accept = i_beat_valid && o_beat_ready;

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

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      nofit_r     <= 1'b0;
    end else begin
      if (o_beat_ready) begin
        out_valid_r <= i_beat_valid;
      end
      nofit_r <= accept && i_beat.sop && i_info.sig_valid && !sig_fit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      o_beat.data   <= beat_data;
      o_beat.sop    <= i_beat.sop;
      o_beat.eop    <= i_beat.eop;
      o_beat.nbytes <= i_beat.nbytes;
      if (i_beat.sop) begin
        o_info              <= i_info;
        o_info.sig_valid    <= sig_fit;
        o_info.sig_crc_part <= sig_fit ? sig_part : '0;
      end
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_nofit = nofit_r;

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
`endif

endmodule
