// Signature extraction from the end of a received frame.
module vt_rx_dec_sig
  import vt_pkg::*;
  import vt_crc32_pkg::*;
#(
    localparam int POS_W = 6
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic [   MII_DW-1:0] i_data,
    input  logic [    POS_W-1:0] i_end_pos,  // terminate position in this word
    input  logic [          5:0] i_offset,
    output logic                 o_valid,
    output logic                 o_ok,
    output logic [SIG_SID_W-1:0] o_stream,
    output logic [    SEQ_W-1:0] o_seq,
    output ts_t                  o_tx_ts
);

  localparam int HIST_WORDS = 4;
  localparam int HIST_BYTES = HIST_WORDS * WORD_BYTES;
  localparam int COARSE_BYTES = SIG_BYTES + COL_BYTES;
  localparam int COARSE_N = HIST_BYTES / COL_BYTES;
  localparam int START_W = 7;
  localparam int SIG_W = 8 * SIG_BYTES;
  // The signature starts 24 bytes plus the offset before the terminate, and
  // the terminate word is the newest of the four held.
  localparam int START_BASE = (HIST_WORDS - 1) * WORD_BYTES - SIG_BYTES - FCS_BYTES;
  localparam logic [31:0] RESIDUE_RAW = ~CRC32_RESIDUE;

  // The signature CRC is evaluated in matrix form, which gives each bit one
  // balanced XOR tree. The serial form synthesizes into XOR chains that take
  // most of the cycle.
  localparam logic [31:0] SIG_CRC_INIT = crc32_apply_state(
      crc32_zero_matrix(SIG_BYTES), CRC32_INIT
  );
  localparam crc32_dmat_t SIG_CRC_DATA = crc32_data_matrix(SIG_BYTES);

  // WORD HISTORY
  logic [MII_DW-1:0] hist_r[HIST_WORDS-1];

  always_ff @(posedge i_clk) begin
    hist_r[0] <= i_data;
    for (int word = 1; word < HIST_WORDS - 1; word++) begin
      hist_r[word] <= hist_r[word-1];
    end
  end

  logic [8*HIST_BYTES-1:0] window;
  logic [     START_W-1:0] start;

  assign window = {i_data, hist_r[0], hist_r[1], hist_r[2]};
  assign start  = START_W'(START_BASE) + START_W'(i_end_pos) - START_W'(i_offset);

  // COARSE SELECT
  logic                      coarse_valid_r;
  logic [8*COARSE_BYTES-1:0] coarse_r;
  logic [               2:0] fine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_valid_r <= 1'b0;
    end else begin
      coarse_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    coarse_r <= '0;
    for (int choice = 0; choice < COARSE_N; choice++) begin
      if (start[START_W-1:3] == 4'(choice)) begin
        coarse_r <= (8 * COARSE_BYTES)'(window >> (8 * COL_BYTES * choice));
      end
    end
    fine_r <= start[2:0];
  end

  // FINE SELECT
  logic             fine_valid_r;
  logic [SIG_W-1:0] sig_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_valid_r <= 1'b0;
    end else begin
      fine_valid_r <= coarse_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sig_r <= SIG_W'(coarse_r >> (8 * fine_r));
  end

  // SIGNATURE CRC
  function automatic logic [7:0] sig_byte(input logic [SIG_W-1:0] sig, input int index);
    return sig[8*index+:8];
  endfunction

  logic                 crc_valid_r;
  logic [         31:0] crc_raw_r;
  logic                 magic_r;
  logic [SIG_SID_W-1:0] crc_stream_r;
  logic [    SEQ_W-1:0] crc_seq_r;
  ts_t                  crc_tx_ts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_valid_r <= 1'b0;
    end else begin
      crc_valid_r <= fine_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    crc_raw_r <= SIG_CRC_INIT ^ crc32_apply_data(SIG_CRC_DATA, CRC_DATA_W'(sig_r));
    magic_r <= {sig_byte(sig_r, 14), sig_byte(sig_r, 15)} == SIG_MAGIC;
    crc_tx_ts_r.sec <= {
      sig_byte(sig_r, 0), sig_byte(sig_r, 1), sig_byte(sig_r, 2), sig_byte(sig_r, 3)
    };
    crc_tx_ts_r.ns <= {
      sig_byte(sig_r, 4), sig_byte(sig_r, 5), sig_byte(sig_r, 6), sig_byte(sig_r, 7)
    };
    crc_stream_r <= {sig_byte(sig_r, 8), sig_byte(sig_r, 9)};
    crc_seq_r <= {
      sig_byte(sig_r, 10), sig_byte(sig_r, 11), sig_byte(sig_r, 12), sig_byte(sig_r, 13)
    };
  end

  // CHECK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= crc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ok     <= magic_r && (crc_raw_r == RESIDUE_RAW);
    o_stream <= crc_stream_r;
    o_seq    <= crc_seq_r;
    o_tx_ts  <= crc_tx_ts_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_end_pos, i_offset}
  ))
  else $error("vt_rx_dec_sig: unknown end position or offset");
`endif

endmodule
