// Capture sizes, configuration and record queue types.
package vt_cap_pkg;
  import vt_pkg::*;

  // RING
  localparam int RING_COL_W = 13;  // 8-byte ring columns
  localparam int RING_BANKS = 8;
  localparam int BANK_W = 3;
  localparam int BANK_ROWS = 1024;
  localparam int ROW_W = 10;
  localparam int COL_W = 64;
  localparam int HDR_COLS = 2;
  localparam int HDR_W = HDR_COLS * COL_W;

  // RECORDS
  localparam int FCOL_W = 11;  // frame column index, 0 to 2047
  localparam int TAG_W = 3;  // run number, steps at every ARM
  localparam int CREDITS = 28;  // records started and not yet in the ring, 4,032 bits of queue
  localparam int CREDIT_W = 6;
  localparam int ALLOC_W = 3;  // records started in one word, 0 to 4
  localparam int COUNT_W = 32;
  localparam int PRE_W = 11;
  localparam int POST_W = 12;
  // Formal runs shrink the record start history through VT_CAP_HIST_W.
`ifdef VT_CAP_HIST_W
  localparam int HIST_W = `VT_CAP_HIST_W;
`else
  localparam int HIST_W = 11;
`endif
  localparam int HIST_DEPTH = 1 << HIST_W;

  // Verdicts follow the analyzer record by a fixed number of cycles.
  localparam int SEQ_LAG = 5;
  localparam int LAT_LAG = 3;

  // TRIGGER CLASSES
  localparam int CLASS_N = 10;
  localparam int CLASS_FCS = 0;
  localparam int CLASS_RUNT = 1;
  localparam int CLASS_OVERSIZE = 2;
  localparam int CLASS_CODE = 3;
  localparam int CLASS_LOST = 4;
  localparam int CLASS_DUPLICATE = 5;
  localparam int CLASS_REORDERED = 6;
  localparam int CLASS_LATE = 7;
  localparam int CLASS_LAT_RANGE = 8;
  localparam int CLASS_MATCH = 9;

  // FIELD MATCH
  localparam int MATCH_BYTES = 16;
  localparam int SLOT_BYTES = 24;  // pattern placed on three frame columns
  localparam int NEED_W = 15;

  // Configuration taken at ARM
  typedef struct packed {
    logic [LEN_W-1:0]           slice;
    logic [PRE_W-1:0]           pre;
    logic [POST_W-1:0]          post;
    logic [CLASS_N-1:0]         trig_mask;
    logic [FCOL_W-1:0]          match_col;   // first frame column of the pattern
    logic [NEED_W-1:0]          match_need;  // shortest frame that holds every masked byte
    logic [SLOT_BYTES-1:0][7:0] slot_data;
    logic [SLOT_BYTES-1:0][7:0] slot_mask;
  } cap_cfg_t;

  // One frame whose record the decoder will deliver on one of its lanes
  typedef struct packed {
    logic                  credit;  // ring space taken
    logic                  busy;    // not written, 28 records held
    logic [TAG_W-1:0]      tag;
    logic [RING_COL_W-1:0] pos;
    logic                  match;
  } cap_entry_t;

  // Frames that end in one word, in the decoder's lane order
  typedef cap_entry_t [STAT_LANES-1:0] cap_entries_t;

  // Decoder record fields that a capture record keeps
  typedef struct packed {
    logic [LEN_W-1:0]     len;
    rx_ts_t               rx_ts;
    logic                 fcs_err;
    logic                 runt;
    logic                 oversize;
    logic                 code_err;
    logic                 sig_ok;
    logic [SIG_SID_W-1:0] stream;
  } cap_rec_t;

  // Record joined with its frame and verdicts, waiting to be judged
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [RING_COL_W-1:0] pos;
    logic                  match;
    cap_rec_t              rec;
    seq_class_e            seq_class;
    logic                  lost;
    logic                  range_err;
  } cap_item_t;

  // Header write waiting for its ring banks
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [RING_COL_W-1:0] pos;
    logic [HDR_W-1:0]      data;
  } cap_hdr_t;

  typedef struct packed {
    logic wrapped;
    logic stopped;
    logic triggered;
    logic armed;
  } cap_flags_t;

  typedef struct packed {
    cap_flags_t            flags;
    logic [RING_COL_W-1:0] trig_pos;
    logic [RING_COL_W-1:0] first_pos;
    logic [RING_COL_W-1:0] write_pos;
    logic [COUNT_W-1:0]    records;
    logic [COUNT_W-1:0]    trig_index;
    logic [COUNT_W-1:0]    skip_busy;
  } cap_stat_t;

endpackage
