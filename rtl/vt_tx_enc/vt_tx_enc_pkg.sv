// Internal records of the transmit MII encoder.
package vt_tx_enc_pkg;
  import vt_pkg::*;

  // PIPELINE OFFSETS
  // The placement stage samples the column times of the word it places, so
  // the placed word register behind it is PLACE_LEAD cycles ahead of the
  // port. The launch decision sits one register earlier.
  localparam int PLACE_LEAD = TX_STAMP_LEAD - 1;
  localparam int LAUNCH_LEAD = PLACE_LEAD + 2;  // decision cycle to port cycle

  // STORAGE
  localparam int HALF_W = MII_DW;
  localparam int HALF_BYTES = WORD_BYTES;
  localparam int ROW_N = 512;  // 32 KiB of frame data
  localparam int ROW_PTR_W = $clog2(ROW_N) + 1;
  localparam int HALF_QUEUE_N = 16;
  localparam int INFO_QUEUE_N = 16;
  // Frames held from their first beat to their launch, one per row. Every
  // frame takes at least one row, so the frame count never stops the builder
  // before the rows do. A queue of 128 held back the release of 64-byte
  // frames keyed inside the lookahead, up to 341 of them at the 8-byte gap.
  localparam int LAUNCH_DESC_N = ROW_N;
  localparam int DESC_CNT_W = $clog2(LAUNCH_DESC_N + 1);
  localparam int SLOT_N = 2;  // frames open in one word
  localparam int HALF_CNT_W = 9;  // halves of a maximum frame
  localparam int REM_W = 15;  // wire bytes of one frame
  localparam int SIG_OFF_W = 16;
  localparam int LANE_OFF_W = 7;  // signed lane offset within reach of a word

  // Frame fields the encoder keeps.
  typedef struct packed {
    stime_t           key;
    logic             tod_gate;
    tod_t             tod_key;
    logic [LEN_W-1:0] len;
    logic             fcs_err;
  } enc_info_t;

  localparam int INFO_W = $bits(enc_info_t);

  // Launch descriptor fields the encoder keeps. The checksum field lies at
  // frame byte 120 at most.
  localparam int CSUM_POS_W = 7;

  typedef struct packed {
    logic                        sig_valid;
    logic [LEN_W-1:0]            sig_pos;
    logic [31:0]                 sig_crc_part;
    l4_kind_e                    csum_kind;
    logic [CSUM_POS_W-1:0]       csum_pos;
    logic [15:0]                 csum_part;
    logic [SIG_LAUNCH_BYTES-1:0] csum_sig_mask;
    logic                        csum_sig_odd;
    logic                        csum_skip;
  } frame_desc_t;

  typedef struct packed {
    logic       sop;
    logic       eop;
    logic [6:0] nbytes;
    enc_info_t  info;    // sop row only
  } row_meta_t;

  typedef struct packed {
    row_meta_t         meta;
    logic [BEAT_W-1:0] data;
  } fifo_row_t;

  localparam int ROW_W = $bits(fifo_row_t);

  // Per-frame notes that travel with a placed word.
  typedef struct packed {
    logic                         crc_valid;  // frame has data bytes in the word
    logic                         sof;
    logic                         eof;
    logic [4:0]                   first;
    logic [4:0]                   last;
    logic                         sig_here;
    logic signed [LANE_OFF_W-1:0] sig_off;    // lane of signature byte 0
    logic                         csum_here;
    logic signed [LANE_OFF_W-1:0] csum_off;   // lane of the checksum's high byte
  } slot_note_t;

  // The frame that the placement stage starts
  typedef struct packed {
    logic        valid;
    logic [1:0]  col;
    logic        slot;
    frame_desc_t desc;
  } start_t;

  typedef struct packed {
    logic [MII_DW-1:0]       data;
    logic [MII_CW-1:0]       ctrl;
    slot_note_t [SLOT_N-1:0] slot;
    logic                    fcs_valid;
    logic [5:0]              fcs_rem;    // frame bytes left from lane 0, terminate included
    logic                    fcs_slot;
    logic                    fcs_err;
    tx_evt_t                 evt;
    logic                    csum_skip;  // with evt
  } placed_word_t;

  function automatic placed_word_t idle_word();
    placed_word_t word;
    word = '0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      word.data[8*lane+:8] = CC_IDLE;
    end
    word.ctrl = '1;
    return word;
  endfunction

endpackage
