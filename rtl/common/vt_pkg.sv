// Shared widths, codes and record types of the port engine.
package vt_pkg;

  // Every unit imports the whole package and uses a few of its constants.
  // verilator lint_off UNUSEDPARAM

  // MII WORD
  localparam int MII_DW = 256;
  localparam int MII_CW = 32;
  localparam int WORD_BYTES = 32;
  localparam int COL_N = 4;
  localparam int COL_BYTES = 8;

  localparam logic [7:0] CC_IDLE = 8'h07;
  localparam logic [7:0] CC_START = 8'hFB;
  localparam logic [7:0] CC_TERM = 8'hFD;
  localparam logic [7:0] CC_ERROR = 8'hFE;
  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hD5;

  // FRAME LIMITS
  localparam int LEN_W = 14;  // frame length in bytes, FCS included
  localparam int FRAME_MIN = 64;
  localparam int FRAME_MAX = 9216;
  localparam int FCS_BYTES = 4;
  localparam int PREAMBLE_BYTES = 8;  // start code, six preamble bytes, SFD
  localparam int PORT_IPG_DEFAULT = 12;
  localparam int PORT_IPG_MIN = 8;  // smaller settings act as 8
  localparam int DIC_MAX = 7;

  // STREAMS
  // Formal runs shrink the launch queue through VT_TX_STREAMS. A reduced
  // layout of the scheduler also narrows the stream number through
  // VT_TX_SID_W, which must then be $clog2 of the stream count.
`ifdef VT_TX_STREAMS
  localparam int TX_STREAMS = `VT_TX_STREAMS;
`else
  localparam int TX_STREAMS = 256;
`endif
`ifdef VT_TX_SID_W
  localparam int TX_SID_W = `VT_TX_SID_W;
`else
  localparam int TX_SID_W = 8;
`endif
  // The analyzers' state shrinks through VT_RX_STREAMS.
`ifdef VT_RX_STREAMS
  localparam int RX_STREAMS = `VT_RX_STREAMS;
  localparam int RX_SID_W = $clog2(`VT_RX_STREAMS);
`else
  localparam int RX_STREAMS = 1024;
  localparam int RX_SID_W = 10;
`endif
  localparam int SIG_SID_W = 16;
  localparam int SEQ_W = 32;

  // SIGNATURE
  localparam int SIG_BYTES = 20;
  localparam int SIG_CRC_SPAN = 16;  // bytes covered by the signature CRC
  localparam logic [15:0] SIG_MAGIC = 16'h5654;

  // TIME
  // Time of day is seconds, nanoseconds (0 to 999,999,999) and a 32-bit binary
  // fraction of a nanosecond. Receive stamps keep 8 fraction bits.
  localparam int SEC_W = 32;
  localparam int NS_W = 32;
  localparam int FRAC_W = 32;
  localparam int RX_FRAC_W = 8;
  localparam int INC_NS_W = 8;
  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;
  localparam logic [INC_NS_W-1:0] INC_NS_DEFAULT = 8'd2;
  localparam logic [FRAC_W-1:0] INC_FRAC_DEFAULT = 32'h8F5C_28F4;  // a multiple of 4, so four equal columns

  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } tod_t;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } ts_t;

  typedef struct packed {
    logic [SEC_W-1:0]     sec;
    logic [NS_W-1:0]      ns;
    logic [RX_FRAC_W-1:0] frac;
  } rx_ts_t;

  // Schedule time counts bytes on the transmit wire. It is the byte position of
  // column 0 of the word at the transmit MII port, 32 more every cycle.
  localparam int STIME_W = 48;
  typedef logic [STIME_W-1:0] stime_t;

  // Pipeline offsets compensated by the time-of-day views. TX_STAMP_LEAD is
  // the number of cycles from the encoder stage that samples the transmit
  // column times to the transmit MII port. RX_STAMP_LAG is the number of cycles
  // from the receive MII port to the decoder stage that samples the receive
  // column times.
  localparam int TX_STAMP_LEAD = 9;
  localparam int RX_STAMP_LAG = 3;
  localparam int PPS_SYNC_LAG = 3;  // two synchronizer flops and the edge detect

  // Time-of-day view of the launch gate: the columns of the word TX_GATE_LEAD
  // cycles ahead of the transmit port. Column time is (sec, ns[carry],
  // frac). Its nanoseconds may reach 10^9 without the carry into the
  // seconds, which the gate compare allows for. The fraction carry selects
  // among sums made beforehand, so the view needs no carry chain past the
  // fraction. The transmit column times are this view rounded to the
  // nanosecond in two stages.
  localparam int TX_GATE_LEAD = TX_STAMP_LEAD + 2;
  localparam int GATE_CARRY_N = 4;
  localparam int GATE_NUM_W = 12;  // gated frames numbered modulo 2^12

  typedef struct packed {
    logic [GATE_CARRY_N-1:0][NS_W:0] ns;     // nanoseconds with a carry of 0 to 3
    logic [1:0]                      carry;
    logic [FRAC_W-1:0]               frac;
  } gate_col_t;

  typedef struct packed {
    logic [SEC_W-1:0]      sec;
    logic [SEC_W-1:0]      sec_next;  // sec + 1
    gate_col_t [COL_N-1:0] col;
  } gate_time_t;

  // Scheduler lookahead. A frame is released once its key is at most
  // LOOKAHEAD_BYTES past the current schedule time. A start command places the
  // first key no earlier than START_LEAD_BYTES ahead.
  localparam int LOOKAHEAD_BYTES = 24576;
  localparam int START_LEAD_BYTES = 28672;

  // STREAM TABLE
  // One stream has 64 words: 32 in the main table and 32 in the extension.
  // Words 0 to 15 of each are read by the scheduler, 16 to 31 by the frame
  // builder. Each part is one 1,024-bit table row, main words in the lower half.
  localparam int TBL_ROW_W = 1024;
  localparam int TBL_RD_LAT = 2;  // cycles from grant to read data

  typedef enum logic [1:0] {
    MODE_FIXED_GAP = 2'd0,
    MODE_RATE      = 2'd1,
    MODE_BURST     = 2'd2,
    MODE_ABSOLUTE  = 2'd3
  } stream_mode_e;

  typedef enum logic [1:0] {
    LEN_FIXED    = 2'd0,
    LEN_STEPPED  = 2'd1,
    LEN_RANDOM   = 2'd2,
    LEN_WEIGHTED = 2'd3
  } len_mode_e;

  typedef enum logic [1:0] {
    PAYLOAD_INCREMENT = 2'd0,
    PAYLOAD_PRBS      = 2'd1
  } payload_e;

  typedef struct packed {
    stream_mode_e     mode;
    len_mode_e        len_mode;
    logic [LEN_W-1:0] len_a;         // fixed length, or stepped minimum
    logic [LEN_W-1:0] len_b;         // stepped maximum
    logic [LEN_W-1:0] len_step;
    logic [23:0]      gap;           // fixed-gap bytes after the FCS
    logic [47:0]      period;        // rate period, integer bytes
    logic [31:0]      period_rem;
    logic [31:0]      period_den;
    logic [31:0]      repeat_count;  // 0 runs until stopped
    logic [SEQ_W-1:0] first_seq;
  } gen_cfg_t;

  // Header modifiers of the builder
  localparam int MOD_COUNT = 4;

  typedef enum logic [1:0] {
    MOD_OFF       = 2'd0,
    MOD_INCREMENT = 2'd1,
    MOD_DECREMENT = 2'd2,
    MOD_RANDOM    = 2'd3
  } mod_mode_e;

  typedef struct packed {
    mod_mode_e   mode;
    logic [5:0]  last;   // byte that holds the field's bit 0
    logic [4:0]  width;  // field bits minus 1
    logic [31:0] mask;
    logic [31:0] start;
    logic [31:0] limit;  // END
    logic [31:0] step;
  } mod_cfg_t;

  typedef struct packed {
    logic                     sig_en;
    logic                     sig_from_end;
    payload_e                 payload;
    logic                     fcs_err;
    logic [10:0]              tpl_base;      // 64-byte units
    logic [LEN_W-1:0]         tpl_len;
    logic [LEN_W-1:0]         sig_offset;
    logic [30:0]              prbs_seed;
    logic                     ip_en;
    logic                     ip_v6;
    logic                     l4_en;         // transport checksum correction
    logic [5:0]               ip_offset;
    mod_cfg_t [MOD_COUNT-1:0] mods;
  } bld_cfg_t;

  function automatic logic [31:0] row_word(input logic [TBL_ROW_W-1:0] row, input int index);
    return row[32*index+:32];
  endfunction

  function automatic gen_cfg_t gen_cfg_decode(input logic [TBL_ROW_W-1:0] row);
    gen_cfg_t cfg;
    cfg.mode = stream_mode_e'(row_word(row, 0) [1:0]);
    cfg.len_mode = len_mode_e'(row_word(row, 0) [5:4]);
    cfg.len_a = row_word(row, 1) [LEN_W-1:0];
    cfg.len_b = row_word(row, 2) [LEN_W-1:0];
    cfg.len_step = row_word(row, 3) [LEN_W-1:0];
    cfg.gap = row_word(row, 4) [23:0];
    cfg.period = {row_word(row, 6) [15:0], row_word(row, 5)};
    cfg.period_rem = row_word(row, 7);
    cfg.period_den = row_word(row, 8);
    cfg.repeat_count = row_word(row, 9);
    cfg.first_seq = row_word(row, 10);
    return cfg;
  endfunction

  function automatic bld_cfg_t bld_cfg_decode(input logic [TBL_ROW_W-1:0] row);
    bld_cfg_t cfg;
    cfg.sig_en = row_word(row, 0) [0];
    cfg.sig_from_end = row_word(row, 0) [1];
    cfg.payload = payload_e'(row_word(row, 0) [3:2]);
    cfg.fcs_err = row_word(row, 0) [4];
    cfg.tpl_base = row_word(row, 1) [10:0];
    cfg.tpl_len = row_word(row, 2) [LEN_W-1:0];
    cfg.sig_offset = row_word(row, 3) [LEN_W-1:0];
    cfg.prbs_seed = row_word(row, 4) [30:0];
    cfg.ip_en = row_word(row, 5) [0];
    cfg.ip_v6 = row_word(row, 5) [1];
    cfg.l4_en = row_word(row, 5) [2];
    cfg.ip_offset = row_word(row, 5) [13:8];
    for (int index = 0; index < MOD_COUNT; index++) begin
      cfg.mods[index].mode  = mod_mode_e'(row_word(row, 6 + index) [1:0]);
      cfg.mods[index].last  = row_word(row, 6 + index) [13:8];
      cfg.mods[index].width = row_word(row, 6 + index) [20:16];
      cfg.mods[index].mask  = row_word(row, 10 + index);
      cfg.mods[index].start = row_word(row, 16 + 4 * index);
      cfg.mods[index].limit = row_word(row, 17 + 4 * index);
      cfg.mods[index].step  = row_word(row, 18 + 4 * index);
    end
    return cfg;
  endfunction

  // Table read port. A request is taken in a cycle in which ready is set for
  // its bank, and the requester holds it until then. Read data and its bank
  // follow TBL_RD_LAT cycles after that cycle. ready comes from registers
  // alone, so no path runs from the request back to the requester.
  typedef struct packed {
    logic                req;
    logic [TX_SID_W-1:0] row;
    logic                bank;  // builder port only, ignored by the generator port
  } tbl_req_t;

  typedef struct packed {
    logic [1:0]           ready;   // by bank, both equal on the generator port
    logic                 rvalid;
    logic                 bank;
    logic [TBL_ROW_W-1:0] rdata;
  } tbl_rsp_t;

  // STREAM COMMANDS
  typedef enum logic [1:0] {
    SCMD_NONE  = 2'd0,
    SCMD_START = 2'd1,
    SCMD_STOP  = 2'd2
  } stream_op_e;

  typedef struct packed {
    logic                valid;
    stream_op_e          op;
    logic                all;        // every stream
    logic [TX_SID_W-1:0] stream;
    stime_t              start_key;
  } stream_cmd_t;

  // TRANSMIT DESCRIPTOR
  typedef struct packed {
    logic [TX_SID_W-1:0] stream;
    logic                bank;
    logic [SEQ_W-1:0]    seq;
    logic [31:0]         index;     // frame number since the stream's start, wrapping
    logic                first;     // frame 0 of a start (the index alone wraps)
    logic [LEN_W-1:0]    len;
    stime_t              key;
    // A gated frame also waits for the first column whose time of day is at
    // or after tod_key: absolute-time frames and frame 0 of a timed start.
    logic                tod_gate;
    tod_t                tod_key;
  } tx_desc_t;

  // FRAME-ALIGNED BEAT
  // Bytes 0 to 63 of a beat are frame bytes 64*n to 64*n+63. Beats carry the
  // frame without its FCS, which the encoder appends.
  localparam int BEAT_BYTES = 64;
  localparam int BEAT_W = 512;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              sop;
    logic              eop;
    logic [6:0]        nbytes;  // 1 to 64, 64 unless eop
  } beat_t;

  // TRANSPORT CHECKSUM
  // Every field that the L3 correction reads or writes lies in frame bytes 0
  // to 127, the first two beats.
  localparam int HDR_POS_W = 7;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam int L4_UDP_SUM_OFS = 6;  // checksum field from the transport header
  localparam int L4_TCP_SUM_OFS = 16;

  typedef enum logic [1:0] {
    L4_NONE = 2'd0,
    L4_UDP  = 2'd1,
    L4_TCP  = 2'd2
  } l4_kind_e;

  // Transport header of a frame as the builder found it. kind is L4_NONE
  // unless the stream asks for the correction and the L3 correction acts.
  typedef struct packed {
    l4_kind_e             kind;
    logic                 v6;
    logic [HDR_POS_W-1:0] l3_pos;  // o, even, at most 44
    logic [HDR_POS_W-1:0] l4_pos;  // u, even, at most 104
  } l4_info_t;

  // Frame sideband from the builder to the inserter, the checksum
  // accumulator and the encoder, valid with the sop beat. The launch
  // descriptor repeats the signature fields, for the launch-time writers.
  typedef struct packed {
    tx_desc_t         desc;
    logic             fcs_err;
    logic             sig_valid;     // signature written into this frame
    logic [LEN_W-1:0] sig_pos;       // byte offset of the signature in the frame
    logic [31:0]      sig_crc_part;  // signature CRC with zero timestamp bytes
    l4_info_t         l4;
  } frame_info_t;

  // LAUNCH DESCRIPTOR
  // One per frame, pushed into the encoder's descriptor FIFO after the
  // frame's last beat has entered the encoder, in frame order. It carries
  // everything that the launch-time writers need. A frame is eligible for
  // launch only once its descriptor is in the FIFO.
  //
  // csum_part is the 16-bit one's-complement sum, with end-around carry, of
  // the pseudo-header (addresses, protocol, transport length) and of the
  // segment from the transport header to byte L - 5 as built, with the
  // checksum field and the twelve launch-time bytes of the signature taken as
  // zero. It is 0x0000 only if every word was zero. At launch the encoder
  // adds the launch-time bytes selected by csum_sig_mask in their word
  // positions, the words formed from signature byte 0 on and swapped when
  // csum_sig_odd is set, folds, complements, and writes the field at
  // csum_pos, with 0x0000 sent as 0xFFFF for UDP. csum_kind is L4_NONE when
  // the field must be left as it is, and csum_skip then marks a frame to be
  // counted in TX_CSUM_SKIP at its launch.
  localparam int SIG_STAMP_BYTES = 8;
  localparam int SIG_CRC_BYTES = 4;
  localparam int SIG_LAUNCH_BYTES = SIG_STAMP_BYTES + SIG_CRC_BYTES;

  typedef struct packed {
    logic                        sig_valid;      // signature written into this frame
    logic [LEN_W-1:0]            sig_pos;        // frame byte of signature byte 0
    logic [31:0]                 sig_crc_part;   // signature CRC with zero stamp bytes
    l4_kind_e                    csum_kind;
    logic [LEN_W-1:0]            csum_pos;       // frame byte c, the field's high byte
    logic [15:0]                 csum_part;
    // Bit j below 8 is stamp byte j, bit 8 + k is CRC byte k (signature byte
    // 16 + k). A set bit puts the byte in the sum.
    logic [SIG_LAUNCH_BYTES-1:0] csum_sig_mask;
    logic                        csum_sig_odd;   // sig_pos - u is odd
    logic                        csum_skip;
    // One-step PTP fields, zero until the PTP correction is built.
    logic                        ptp_valid;
    logic [LEN_W-1:0]            ptp_pos;
  } launch_desc_t;

  // TRANSMIT EVENTS
  typedef struct packed {
    logic             valid;
    logic [LEN_W-1:0] len;
    logic             fcs_err;
  } tx_evt_t;

  // RECEIVE RECORD
  // Frames cut by a start or a control character can end in every column of
  // one word, so the port counters take up to one record per column plus one.
  localparam int STAT_LANES = COL_N + 1;

  typedef struct packed {
    logic [LEN_W-1:0]     len;       // saturates at 16383
    logic [15:0]          gap;       // bytes from terminate to start, saturating
    rx_ts_t               rx_ts;
    logic                 fcs_err;
    logic                 runt;
    logic                 oversize;
    logic                 code_err;
    logic                 sig_ok;
    logic [SIG_SID_W-1:0] stream;
    logic [SEQ_W-1:0]     seq;
    ts_t                  tx_ts;
  } rx_rec_t;

  // RECEIVE WORD FOR CAPTURE
  // The decoder's delineated word, four cycles after the receive port. Frame
  // data always begins on a column, so the byte positions below are multiples
  // of 8 except for a frame cut in its preamble. Frame ends fill the lanes in
  // order, as the port records do, and only lane 0 can hold a frame that
  // began in an earlier word.
  localparam int WORD_POS_W = 6;  // byte position in a word, 0 to 32
  typedef logic [STAT_LANES-1:0][WORD_POS_W-1:0] lane_pos_t;

  typedef struct packed {
    logic                  valid;
    logic [MII_DW-1:0]     data;
    logic [STAT_LANES-1:0] end_valid;  // a frame ends in this word
    lane_pos_t             end_start;  // its first data byte here, 0 if it began earlier
    lane_pos_t             end_pos;    // the byte that ends it
    logic [LEN_W-1:0]      end_base;   // data bytes of lane 0 in earlier words
    logic                  open;       // a frame runs into the next word
    logic [LEN_W-1:0]      open_len;   // its data bytes up to the end of this word
  } rx_word_t;

  // Analyzer configuration, active copy.
  typedef struct packed {
    logic [SEQ_W-1:0] first_seq;
    logic [LEN_W-1:0] max_len;
    logic [5:0]       sig_offset;  // 0 to 63
  } an_cfg_t;

  // Latency histogram edges, active copy, in whole nanoseconds.
  localparam int AN_LAT_EDGES = 15;
  localparam int AN_LAT_EDGE_W = 32;
  localparam int AN_LAT_EDGE_INDEX_W = 4;  // one reserved slot after the edges
  typedef logic [AN_LAT_EDGES-1:0][AN_LAT_EDGE_W-1:0] an_edges_t;

  // Sequence verdict classes.
  typedef enum logic [2:0] {
    SEQ_IN_ORDER  = 3'd0,
    SEQ_REORDERED = 3'd1,
    SEQ_DUPLICATE = 3'd2,
    SEQ_LATE      = 3'd3,
    SEQ_UNTRACKED = 3'd4,
    SEQ_NONE      = 3'd7
  } seq_class_e;

  typedef struct packed {
    logic                 valid;
    logic [SIG_SID_W-1:0] stream;
    seq_class_e           cls;
    logic [SEQ_W-1:0]     lost_added;
  } seq_verdict_t;

  // TIME-OF-DAY CONTROL
  typedef struct packed {
    logic                set;
    logic                step;
    logic                slew;
    logic [SEC_W-1:0]    set_sec;
    logic [NS_W-1:0]     set_ns;
    logic [SEC_W-1:0]    step_sec;     // signed seconds
    logic [NS_W-1:0]     step_ns;      // 0 to 999,999,999
    logic [INC_NS_W-1:0] inc_ns;
    logic [FRAC_W-1:0]   inc_frac;
    logic [31:0]         slew_frac;    // signed, added to the increment fraction
    logic [31:0]         slew_cycles;
  } tod_ctrl_t;

  typedef struct packed {
    tod_t now;  // time of the current word at the transmit port
    tod_t pps;  // time of the last PPS rising edge
    logic pps_seen;
    logic slew_active;
    logic jump_wait;  // a SET or STEP waits for gated frames (STATUS.TOD_WAIT)
    stime_t stime;
  } tod_stat_t;

  // REGISTER WINDOWS
  // The requester holds valid with the same address and data until ack, which
  // lasts one cycle. The next request starts no earlier than the cycle after.
  localparam int WIN_AW = 20;

  typedef struct packed {
    logic              valid;
    logic              we;
    logic [WIN_AW-1:0] addr;   // byte offset inside the window, word aligned
    logic [31:0]       wdata;
  } win_req_t;

  typedef struct packed {
    logic        ack;
    logic        err;
    logic [31:0] rdata;
  } win_rsp_t;

  // LENGTH MIX TABLE
  localparam int MIX_ENTRIES = 8;
  localparam int MIX_WEIGHT_W = 8;

  typedef struct packed {
    logic [MIX_ENTRIES-1:0][LEN_W-1:0]        len;
    logic [MIX_ENTRIES-1:0][MIX_WEIGHT_W-1:0] weight;
  } mix_cfg_t;

  // verilator lint_on UNUSEDPARAM

endpackage
