// Signature inserter: stream, sequence, constant and the partial signature CRC.
module vt_sig_ins
  import vt_pkg::*;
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

endmodule
