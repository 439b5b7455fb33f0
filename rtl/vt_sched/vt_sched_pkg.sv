// Scheduler-internal records and the key and length functions.
package vt_sched_pkg;
  import vt_pkg::*;

  localparam int SLOT_N = 2;  // pending frames per stream
  localparam int QUEUE_DEPTH = TX_STREAMS * SLOT_N;
  localparam int QUEUE_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = 32;  // frame index and repeat count
  localparam int ACC_W = 32;
  localparam int GAP8_W = 25;  // gap plus preamble bytes

  // Generator part of one stream row, as held in the configuration cache.
  typedef struct packed {
    logic               rate;
    logic               stepped;
    logic [LEN_W-1:0]   len_a;
    logic [LEN_W-1:0]   len_b;
    logic [LEN_W-1:0]   len_step;
    logic [GAP8_W-1:0]  gap8;
    logic [47:0]        period;
    logic [ACC_W-1:0]   period_rem;
    logic [ACC_W-1:0]   period_den;
    logic [COUNT_W-1:0] repeat_count;
    logic [SEQ_W-1:0]   first_seq;
  } cfg_t;

  // Generation state, describing the next frame to generate.
  typedef struct packed {
    logic               fresh;    // next frame is frame 0, taken from the configuration
    stime_t             key;      // before the clamp
    logic [LEN_W-1:0]   len_raw;
    logic [SEQ_W-1:0]   seq;
    logic [ACC_W-1:0]   acc;
    logic [COUNT_W-1:0] index;
  } gen_state_t;

  // Generation state fields held in RAM
  typedef struct packed {
    logic [LEN_W-1:0]   len_raw;
    logic [SEQ_W-1:0]   seq;
    logic [ACC_W-1:0]   acc;
    logic [COUNT_W-1:0] index;
  } gen_row_t;

  // Committed state fields held in RAM
  typedef struct packed {
    logic [LEN_W-1:0]   len_raw;
    logic [SEQ_W-1:0]   seq;
    logic [COUNT_W-1:0] released;
  } com_row_t;

  // Per-frame details kept beside the queue, one row per stream and slot.
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [LEN_W-1:0]   len;
    logic [LEN_W-1:0]   len_raw;
    logic [COUNT_W-1:0] index;
    logic               last;     // the repeat count ends with this frame
  } pend_t;

  typedef struct packed {
    stime_t              key;
    logic [TX_SID_W-1:0] stream;
    logic                slot;
  } entry_t;

  // One queue position with its compare bits, as moved by the shift.
  typedef struct packed {
    logic   valid;
    logic   killed;
    logic   ins_first;   // this cycle's insert goes before the entry
    logic   cand_first;  // this cycle's candidate goes before the entry
    entry_t entry;
  } queue_slot_t;

  typedef struct packed {
    stream_op_e          op;
    logic                all;
    logic [TX_SID_W-1:0] stream;
    stime_t              first_key;
  } cmd_t;

  // Modular order of schedule times: a is earlier than b.
  function automatic logic key_earlier(input stime_t a, input stime_t b);
    stime_t diff;
    diff = a - b;
    return diff[STIME_W-1];
  endfunction

  // Launch order: earlier key, ties to the lower stream.
  function automatic logic entry_before(input stime_t a_key, input logic [TX_SID_W-1:0] a_stream,
                                        input stime_t b_key, input logic [TX_SID_W-1:0] b_stream);
    return key_earlier(a_key, b_key) || ((a_key == b_key) && (a_stream < b_stream));
  endfunction

  function automatic logic [LEN_W-1:0] clamp_len(input logic [LEN_W-1:0] len_raw);
    if (len_raw < LEN_W'(FRAME_MIN)) begin
      return LEN_W'(FRAME_MIN);
    end
    if (len_raw > LEN_W'(FRAME_MAX)) begin
      return LEN_W'(FRAME_MAX);
    end
    return len_raw;
  endfunction

  function automatic cfg_t cfg_from_row(input logic [TBL_ROW_W-1:0] row);
    gen_cfg_t gen;
    cfg_t     cfg;
    gen              = gen_cfg_decode(row);
    cfg.rate         = (gen.mode == MODE_RATE);
    cfg.stepped      = (gen.len_mode == LEN_STEPPED);
    cfg.len_a        = gen.len_a;
    cfg.len_b        = gen.len_b;
    cfg.len_step     = gen.len_step;
    cfg.gap8         = GAP8_W'(gen.gap) + GAP8_W'(PREAMBLE_BYTES);
    cfg.period       = gen.period;
    cfg.period_rem   = gen.period_rem;
    cfg.period_den   = gen.period_den;
    cfg.repeat_count = gen.repeat_count;
    cfg.first_seq    = gen.first_seq;
    return cfg;
  endfunction

  // Fields the key and length step need, kept in the pipeline registers.
  typedef struct packed {
    logic              rate;
    logic              stepped;
    logic [LEN_W-1:0]  len_a;
    logic [LEN_W-1:0]  len_b;
    logic [LEN_W-1:0]  len_step;
    logic [GAP8_W-1:0] gap8;
    logic [47:0]       period;
  } step_cfg_t;

  // The remaining fields are read in the first generator stage only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic step_cfg_t step_cfg(input cfg_t cfg);
    step_cfg_t step;
    step.rate     = cfg.rate;
    step.stepped  = cfg.stepped;
    step.len_a    = cfg.len_a;
    step.len_b    = cfg.len_b;
    step.len_step = cfg.len_step;
    step.gap8     = cfg.gap8;
    step.period   = cfg.period;
    return step;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Generation state of the frame after the given one.
  function automatic gen_state_t advance(
      input step_cfg_t cfg, input stime_t key, input logic [LEN_W-1:0] len,
      input logic [LEN_W-1:0] len_raw, input logic [SEQ_W-1:0] seq, input logic carry,
      input logic [ACC_W-1:0] acc_next, input logic [COUNT_W-1:0] index);
    gen_state_t           next;
    stime_t               addend_a;
    stime_t               addend_b;
    logic       [LEN_W:0] len_sum;
    if (cfg.rate) begin
      addend_a = cfg.period;
      addend_b = STIME_W'(carry);
    end else begin
      addend_a = STIME_W'(cfg.gap8);
      addend_b = STIME_W'(len);
    end
    len_sum = {1'b0, len_raw} + {1'b0, cfg.len_step};
    next.fresh = 1'b0;
    next.key = key + addend_a + addend_b;
    next.len_raw = (!cfg.stepped || (len_sum > {1'b0, cfg.len_b})) ? cfg.len_a : len_sum[LEN_W-1:0];
    next.seq = seq + 1'b1;
    next.acc = acc_next;
    next.index = index + 1'b1;
    return next;
  endfunction

  // Rate remainder step: the carry into the key and the next remainder.
  function automatic logic [ACC_W:0] rate_step(
      input logic [ACC_W-1:0] acc, input logic [ACC_W-1:0] rem, input logic [ACC_W-1:0] den);
    logic [ACC_W-1:0] sum;
    logic [ACC_W+1:0] diff;
    logic             carry;
    sum   = acc + rem;
    diff  = {2'b00, acc} + {2'b00, rem} - {2'b00, den};
    carry = (den != '0) && !diff[ACC_W+1];
    return {carry, carry ? diff[ACC_W-1:0] : sum};
  endfunction

  // GEN_CTRL word: ENABLE bit
  localparam int ENABLE_BIT = 8;

  function automatic logic row_startable(input logic [TBL_ROW_W-1:0] row);
    logic [31:0] gen_ctrl;
    gen_ctrl = row_word(row, 0);
    return gen_ctrl[ENABLE_BIT] && (gen_ctrl[1:0] inside {MODE_FIXED_GAP, MODE_RATE});
  endfunction

endpackage
