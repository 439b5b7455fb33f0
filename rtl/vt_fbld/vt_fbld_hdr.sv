// Frame builder header stages: modifier fields and the IPv4 correction.
module vt_fbld_hdr
  import vt_pkg::*;
  import vt_fbld_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_beat_valid,
    input  beat_t       i_beat,
    input  frame_info_t i_info,
    // The IPv4 fields are taken by the correction stages.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fbld_hdr_t   i_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_beat_ready,
    output logic        o_beat_valid,
    output beat_t       o_beat,
    output frame_info_t o_info,
    input  logic        i_beat_ready
);

  localparam int STAGES = 6;
  localparam int LAST_STAGE = STAGES - 1;
  localparam int WIDE_W = BEAT_W + 24;  // three bytes below frame byte 0

  // PIPELINE
  logic                        pipe_en;
  logic                        stage_valid_r[   STAGES];
  fbld_beat_t                  stage_r      [   STAGES];
  fbld_beat_t                  stage_nxt    [   STAGES];

  // MODIFIER STAGE
  logic       [BEAT_BYTES-1:0] byte_ok;
  logic       [    BEAT_W-1:0] bit_ok;
  logic       [    BEAT_W-1:0] field_bits   [MOD_COUNT];
  logic       [    BEAT_W-1:0] field_value  [MOD_COUNT];
  logic       [    BEAT_W-1:0] mod_data;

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

  always_comb begin
    stage_nxt[0].beat = i_beat;
    stage_nxt[0].beat.data = mod_data;
    stage_nxt[0].info = i_info;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_nxt[stage] = stage_r[stage-1];
    end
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
`endif

endmodule
