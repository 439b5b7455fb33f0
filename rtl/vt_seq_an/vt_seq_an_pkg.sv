// Sizes, stages and types of the sequence analyzer pipeline.
package vt_seq_an_pkg;
  import vt_pkg::*;
  import vt_an_pkg::*;

  // CONSTANTS
  localparam int STREAM_W = AN_STREAM_W;
  localparam int WINDOW_W = 64;
  localparam int FILL_W = 7;
  localparam int COUNT_W = 48;
  localparam int PIECE_W = COUNT_W / 3;
  localparam int SEQ_LOW_W = 8;  // bits of s - X formed a stage early
  localparam int COUNT_N = 5;
  localparam int EPOCH_W = AN_EPOCH_W;
  localparam int WORD_W = AN_WORD_W;
  localparam int SHIFT_W = 6;
  localparam int STREAM_HIGH_W = SIG_SID_W - STREAM_W;

  // Stages. The op in stage 0 reads the state RAM, the op in stage WB writes
  // it. Each field group is updated in its own stage, so that every loop from
  // one record of a stream to the next is a single stage. The counters are
  // split in three pieces to keep each carry chain short. Stage 2 forms
  // d = s - X and stage 3 sets the new X, so that the loop on X runs through
  // the difference alone.
  localparam int WB = AN_WB;
  localparam int ST_DIFF = 2;
  localparam int ST_WINDOW = 3;  // also the new expected sequence
  localparam int ST_LOW = 4;
  localparam int ST_MID = 5;
  localparam int ST_TOP = 6;
  localparam int ST_VERDICT = 4;
  localparam int GROUPS = ST_TOP - ST_WINDOW + 1;

  // Counter index
  localparam int C_IN_ORDER = 0;
  localparam int C_LOST = 1;
  localparam int C_REORDERED = 2;
  localparam int C_DUPLICATE = 3;
  localparam int C_LATE = 4;

  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(WINDOW_W);
  localparam logic [FILL_W:0] FILL_LIMIT = (FILL_W + 1)'(WINDOW_W);
  localparam logic [SIG_SID_W-1:0] STREAM_LIMIT = SIG_SID_W'(RX_STREAMS);
  localparam logic [2:0] COUNT_LIMIT = 3'(COUNT_N);

  // TYPES
  typedef logic [COUNT_N-1:0][PIECE_W-1:0] piece_set_t;
  typedef logic [COUNT_N-1:0][COUNT_W-1:0] count_set_t;

  typedef struct packed {
    logic [SEQ_W-1:0]    expected;
    logic [WINDOW_W-1:0] window;
    logic [FILL_W-1:0]   fill;
    piece_set_t          count_top;
    piece_set_t          count_mid;
    piece_set_t          count_low;
  } seq_state_t;

  typedef struct packed {
    logic                     track;         // tracked record, updates the state
    logic                     read;          // host read
    logic [STREAM_HIGH_W-1:0] stream_high;   // stream bits above the RAM row
    logic [STREAM_W-1:0]      index;
    logic [SEQ_W-1:0]         seq;
    logic [SEQ_W-1:0]         seq_next;
    logic [WORD_W-1:0]        word;
    logic [EPOCH_W-1:0]       state_epoch;
    logic [EPOCH_W-1:0]       count_epoch;
    logic                     state_valid;
    logic                     count_valid;
    logic [SEQ_W-1:0]         first_seq;
    logic [WB:1]              fwd;           // distance to the youngest older update of the stream
    logic                     fwd_count;     // that update is in the same counter epoch
    logic                     next_keep;     // the update just ahead is of the stream and epoch
    logic                     next_clear;    // the same, with a counter clear in between
    logic                     captured;
    an_snap_t                 snap;
    logic [SEQ_W-1:0]         diff;
    logic [SEQ_W-1:0]         expected_old;
    // Low bits of s - X, formed a stage early against the own row, and
    // against the update one stage ahead for both of its outcomes
    logic                     own_borrow;
    logic [SEQ_LOW_W-1:0]     own_low;
    logic                     adv_borrow;
    logic [SEQ_LOW_W-1:0]     adv_low;
    logic                     keep_borrow;
    logic [SEQ_LOW_W-1:0]     keep_low;
    seq_class_e               cls;
    logic [SEQ_W-1:0]         lost_added;
    count_set_t               delta;
    logic [COUNT_N-1:0]       carry_low;
    logic [COUNT_N-1:0]       carry_mid;
  } seq_op_t;

  typedef seq_state_t [GROUPS-1:0] seq_groups_t;

  // Record or host read as registered ahead of stage 0
  typedef struct packed {
    logic                 track;
    logic                 read;
    logic [SIG_SID_W-1:0] stream;
    logic [STREAM_W-1:0]  index;      // RAM row of the record or the read
    logic [SEQ_W-1:0]     seq;
    logic [WORD_W-1:0]    word;
    logic [SEQ_W-1:0]     first_seq;
    seq_class_e           cls;
  } seq_entry_t;

  // Counter clears keep X and W and restart the fill count and the counters.
  function automatic seq_state_t count_mask(input seq_state_t state, input logic keep);
    seq_state_t result;
    result = state;
    if (!keep) begin
      result.fill = '0;
      result.count_top = '0;
      result.count_mid = '0;
      result.count_low = '0;
    end
    return result;
  endfunction

  // Fields updated in stage ST_WINDOW + group, besides X
  function automatic seq_state_t group_mask(input int group);
    seq_state_t mask;
    mask = '0;
    case (group)
      0: begin
        mask.window = '1;
        mask.fill   = '1;
      end
      1: mask.count_low = '1;
      2: mask.count_mid = '1;
      default: mask.count_top = '1;
    endcase
    return mask;
  endfunction

  // Forwarding masks of stages 0 and 1
  localparam seq_state_t COUNT_START = count_mask('0, 1'b0);
  localparam seq_state_t COUNT_KEEP = count_mask('1, 1'b0) ^ COUNT_START;
  localparam seq_groups_t GROUP_FIELDS = {
    group_mask(3), group_mask(2), group_mask(1), group_mask(0)
  };

  // X after an op in stage 3
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SEQ_W-1:0] expected_after(input seq_op_t op);
    // verilator lint_on UNUSEDSIGNAL
    return (op.track && !op.diff[SEQ_W-1]) ? op.seq_next : op.expected_old;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The upper word bit selects the unit and is checked before the read.
  function automatic logic [31:0] word_select(input seq_state_t state,
                                              input logic [WORD_W-1:0] word);
    // verilator lint_on UNUSEDSIGNAL
    logic [31:0] value;
    logic [2:0] index;
    logic [COUNT_W-1:0] count;
    index = word[3:1] - 3'd2;
    if (index >= COUNT_LIMIT) begin
      index = '0;
    end
    count = {state.count_top[index], state.count_mid[index], state.count_low[index]};
    case (word[3:0])
      4'd0: value = state.expected;
      4'd1: value = state.window[31:0];
      4'd2: value = state.window[63:32];
      4'd3: value = 32'(state.fill);
      4'd14, 4'd15: value = '0;
      default: value = word[0] ? 32'(count[COUNT_W-1:32]) : count[31:0];
    endcase
    return value;
  endfunction

endpackage
