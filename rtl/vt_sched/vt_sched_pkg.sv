// Scheduler-internal records and the key and length functions.
package vt_sched_pkg;
  import vt_pkg::*;

  localparam int SLOT_N = 2;  // pending frames per stream
  localparam int QUEUE_DEPTH = TX_STREAMS * SLOT_N;
  localparam int QUEUE_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = 32;  // frame index and repeat count
  localparam int ACC_W = 32;
  localparam int GAP8_W = 25;  // gap plus preamble bytes
  localparam int BURST_GAP8_W = 33;  // inter-burst gap plus preamble bytes
  localparam int LFSR_W = 32;
  localparam int DRAW_W = 16;  // generator bits drawn per frame
  localparam int BURST_POS_W = 16;
  localparam int MIX_SUM_W = MIX_WEIGHT_W + $clog2(MIX_ENTRIES);

  // Stream table words of the scheduler beyond the generator fields
  localparam int WORD_BURST_LEN = 11;
  localparam int WORD_BURST_GAP = 12;
  localparam int WORD_LEN_SEED = 13;

  // Generator part of one stream row, as held in the configuration cache.
  typedef struct packed {
    logic                    rate;
    logic                    burst;
    len_mode_e               len_mode;
    logic [LEN_W-1:0]        len_a;
    logic [LEN_W-1:0]        len_b;
    logic [LEN_W-1:0]        len_step;
    logic [GAP8_W-1:0]       gap8;
    logic [47:0]             period;
    logic [ACC_W-1:0]        period_rem;
    logic [ACC_W-1:0]        period_den;
    logic [COUNT_W-1:0]      repeat_count;
    logic [SEQ_W-1:0]        first_seq;
    logic [BURST_POS_W-1:0]  burst_len;     // at least 1
    logic [BURST_GAP8_W-1:0] burst_gap8;
    logic [LFSR_W-1:0]       len_seed;      // nonzero
  } cfg_t;

  // Generation state, describing the next frame to generate.
  typedef struct packed {
    logic                   fresh;    // next frame is frame 0, taken from the configuration
    stime_t                 key;      // before the clamp
    logic [LEN_W-1:0]       len_raw;
    logic [SEQ_W-1:0]       seq;
    logic [ACC_W-1:0]       acc;
    logic [COUNT_W-1:0]     index;
    logic [LFSR_W-1:0]      lfsr;     // already advanced for the next frame
    logic [BURST_POS_W-1:0] pos;
    logic [COUNT_W-1:0]     bursts;
  } gen_state_t;

  // Generation state fields held in RAM
  typedef struct packed {
    logic [LEN_W-1:0] len_raw;
    logic [SEQ_W-1:0] seq;
    logic [ACC_W-1:0] acc;
    logic [COUNT_W-1:0] index;
    logic [LFSR_W-1:0] lfsr;
    logic [BURST_POS_W-1:0] pos;
    logic [COUNT_W-1:0] bursts;
  } gen_row_t;

  // Committed state fields held in RAM
  // Burst position and count are those after the released frame, so a
  // position of 0 means that the frame ended its burst.
  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic [LEN_W-1:0] len_raw;
    logic [SEQ_W-1:0] seq;
    logic [COUNT_W-1:0] released;
    logic [LFSR_W-1:0] lfsr;
    logic [BURST_POS_W-1:0] pos;
    logic [COUNT_W-1:0] bursts;
  } com_row_t;

  // Per-frame details kept beside the queue, one row per stream and slot.
  typedef struct packed {
    logic                   first;     // frame 0 since the start
    logic                   gated;     // launch also waits for tod_key
    logic                   absolute;  // keyed in time of day
    tod_t                   tod_key;
    logic [SEQ_W-1:0]       seq;
    logic [LEN_W-1:0]       len;
    logic [LEN_W-1:0]       len_raw;
    logic [COUNT_W-1:0]     index;
    logic                   last;      // the repeat count ends with this frame
    logic [LFSR_W-1:0]      lfsr;
    logic [BURST_POS_W-1:0] pos;       // after this frame
    logic [COUNT_W-1:0]     bursts;    // after this frame
  } pend_t;

  typedef struct packed {
    stime_t              key;
    logic [TX_SID_W-1:0] stream;
    logic                slot;
    logic                absolute;  // removed while a SET or STEP waits
  } entry_t;

  // One queue position with its compare bits, as moved by the shift.
  typedef struct packed {
    logic   valid;
    logic   killed;
    logic   ins_first;   // this cycle's insert goes before the entry
    logic   cand_first;  // this cycle's candidate goes before the entry
    logic   bank;        // pending-frame bank that holds the entry's row
    entry_t entry;
  } queue_slot_t;

  typedef struct packed {
    stream_op_e          op;
    logic                all;
    logic [TX_SID_W-1:0] stream;
    stime_t              first_key;
  } cmd_t;

  // KILL
  // A kill removes one stream, every stream, or a set of streams in one
  // group of 16, whose upper stream bits are those of the stream field.
  localparam int KILL_GROUP_W = 16;
  localparam int KILL_MEMBER_W = $clog2(KILL_GROUP_W);

  typedef struct packed {
    logic                    valid;
    logic                    all;
    logic                    group;   // the mask selects within the stream's group
    logic [TX_SID_W-1:0]     stream;
    logic [KILL_GROUP_W-1:0] mask;
  } kill_t;

  function automatic logic kill_hits(input kill_t kill, input logic [TX_SID_W-1:0] stream);
    logic same_group;
    logic member;
    same_group = (stream[TX_SID_W-1:KILL_MEMBER_W] == kill.stream[TX_SID_W-1:KILL_MEMBER_W]);
    member = kill.group ? kill.mask[stream[KILL_MEMBER_W-1:0]] :
        (stream[KILL_MEMBER_W-1:0] == kill.stream[KILL_MEMBER_W-1:0]);
    return kill.valid && (kill.all || (same_group && member));
  endfunction

  // Modular order of schedule times: a is earlier than b.
  // The sign of a - b is the top bits' difference and the borrow out of the
  // lower bits. The borrow is taken from a compare of 12-bit chunks, highest
  // differing chunk first, so the queue's compares need no 47-bit carry chain.
  localparam int KEY_CHUNK_W = 12;
  localparam int KEY_CHUNKS = (STIME_W - 1 + KEY_CHUNK_W - 1) / KEY_CHUNK_W;
  localparam int KEY_LOW_W = KEY_CHUNKS * KEY_CHUNK_W;

  function automatic logic key_earlier(input stime_t a, input stime_t b);
    logic [KEY_LOW_W-1:0] low_a;
    logic [KEY_LOW_W-1:0] low_b;
    logic                 borrow;
    low_a  = KEY_LOW_W'(a[STIME_W-2:0]);
    low_b  = KEY_LOW_W'(b[STIME_W-2:0]);
    borrow = 1'b0;
    for (int chunk = 0; chunk < KEY_CHUNKS; chunk++) begin
      if (low_a[chunk*KEY_CHUNK_W+:KEY_CHUNK_W] != low_b[chunk*KEY_CHUNK_W+:KEY_CHUNK_W]) begin
        borrow = (low_a[chunk*KEY_CHUNK_W+:KEY_CHUNK_W] < low_b[chunk*KEY_CHUNK_W+:KEY_CHUNK_W]);
      end
    end
    return a[STIME_W-1] ^ b[STIME_W-1] ^ borrow;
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
    cfg.burst        = (gen.mode == MODE_BURST);
    cfg.len_mode     = gen.len_mode;
    cfg.len_a        = gen.len_a;
    cfg.len_b        = gen.len_b;
    cfg.len_step     = gen.len_step;
    cfg.gap8         = GAP8_W'(gen.gap) + GAP8_W'(PREAMBLE_BYTES);
    cfg.period       = gen.period;
    cfg.period_rem   = gen.period_rem;
    cfg.period_den   = gen.period_den;
    cfg.repeat_count = gen.repeat_count;
    cfg.first_seq    = gen.first_seq;
    cfg.burst_len    = row_word(row, WORD_BURST_LEN) [BURST_POS_W-1:0];
    if (cfg.burst_len == '0) begin
      cfg.burst_len = BURST_POS_W'(1);
    end
    cfg.burst_gap8 = BURST_GAP8_W'(row_word(row, WORD_BURST_GAP)) + BURST_GAP8_W'(PREAMBLE_BYTES);
    cfg.len_seed   = row_word(row, WORD_LEN_SEED);
    if (cfg.len_seed == '0) begin
      cfg.len_seed = LFSR_W'(1);
    end
    return cfg;
  endfunction

  // Fields the key and length step need, kept in the pipeline registers.
  typedef struct packed {
    logic                    rate;
    logic                    stepped;
    logic [LEN_W-1:0]        len_a;
    logic [LEN_W-1:0]        len_b;
    logic [LEN_W-1:0]        len_step;
    logic [GAP8_W-1:0]       gap8;
    logic [47:0]             period;
    logic [BURST_GAP8_W-1:0] burst_gap8;
  } step_cfg_t;

  // The remaining fields are read in the first generator stage only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic step_cfg_t step_cfg(input cfg_t cfg);
    step_cfg_t step;
    step.rate       = cfg.rate;
    step.stepped    = (cfg.len_mode == LEN_STEPPED);
    step.len_a      = cfg.len_a;
    step.len_b      = cfg.len_b;
    step.len_step   = cfg.len_step;
    step.gap8       = cfg.gap8;
    step.period     = cfg.period;
    step.burst_gap8 = cfg.burst_gap8;
    return step;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Generation state of the frame after the given one.
  function automatic gen_state_t advance(
      input step_cfg_t cfg, input stime_t key, input logic [LEN_W-1:0] len,
      input logic [LEN_W-1:0] len_raw, input logic [SEQ_W-1:0] seq, input logic carry,
      input logic [ACC_W-1:0] acc_next, input logic [COUNT_W-1:0] index,
      input logic [LFSR_W-1:0] lfsr, input logic burst_end, input logic [BURST_POS_W-1:0] pos_next,
      input logic [COUNT_W-1:0] bursts_next);
    gen_state_t           next;
    stime_t               addend_a;
    stime_t               addend_b;
    logic       [LEN_W:0] len_sum;
    if (cfg.rate) begin
      addend_a = cfg.period;
      addend_b = STIME_W'(carry);
    end else if (burst_end) begin
      addend_a = STIME_W'(cfg.burst_gap8);
      addend_b = STIME_W'(len);
    end else begin
      addend_a = STIME_W'(cfg.gap8);
      addend_b = STIME_W'(len);
    end
    len_sum = {1'b0, len_raw} + {1'b0, cfg.len_step};
    next.fresh = 1'b0;
    next.key = key + addend_a + addend_b;
    next.len_raw = (!cfg.stepped || (len_sum > {1'b0, cfg.len_b}) || (len_sum < {1'b0, cfg.len_a})) ?
        cfg.len_a : len_sum[LEN_W-1:0];
    next.seq = seq + 1'b1;
    next.acc = acc_next;
    next.index = index + 1'b1;
    next.lfsr = lfsr_step(lfsr);
    next.pos = pos_next;
    next.bursts = bursts_next;
    return next;
  endfunction

  // Length generator: 16 steps of the recurrence with the taps of
  // x^32 + x^22 + x^2 + x + 1, the new bits shifted in at bit 0. The steps
  // are folded into one mask per bit over the state before them, so that
  // each bit is a single XOR tree rather than the end of a 16-step chain.
  typedef logic [LFSR_W-1:0][LFSR_W-1:0] lfsr_mat_t;  // row j: state bits feeding bit j

  function automatic lfsr_mat_t lfsr_step_matrix();
    lfsr_mat_t              rows;
    logic      [LFSR_W-1:0] feedback;
    for (int row = 0; row < LFSR_W; row++) begin
      rows[row] = LFSR_W'(1) << row;
    end
    for (int step = 0; step < DRAW_W; step++) begin
      feedback = rows[31] ^ rows[21] ^ rows[1] ^ rows[0];
      for (int row = LFSR_W - 1; row > 0; row--) begin
        rows[row] = rows[row-1];
      end
      rows[0] = feedback;
    end
    return rows;
  endfunction

  localparam lfsr_mat_t LFSR_STEP = lfsr_step_matrix();

  function automatic logic [LFSR_W-1:0] lfsr_step(input logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] next;
    for (int row = 0; row < LFSR_W; row++) begin
      next[row] = ^(state & LFSR_STEP[row]);
    end
    return next;
  endfunction

  // The low product bits are dropped by the shift.
  /* verilator lint_off UNUSEDSIGNAL */

  // Random length over len_a to len_b by multiply and shift
  function automatic logic [LEN_W-1:0] random_len(
      input logic [DRAW_W-1:0] draw, input logic [LEN_W-1:0] len_a, input logic [LEN_W-1:0] len_b);
    logic [       LEN_W:0] span;
    logic [DRAW_W+LEN_W:0] product;
    span    = {1'b0, len_b} - {1'b0, len_a} + 1'b1;
    product = draw * span;
    if (len_b < len_a) begin
      return len_a;
    end
    return len_a + product[DRAW_W+:LEN_W];
  endfunction

  // Weighted pick from the mix table, by the draw scaled to the weight sum
  function automatic logic [LEN_W-1:0] mix_len(
      input logic [DRAW_W-1:0] draw, input logic [MIX_SUM_W-1:0] total,
      input logic [MIX_ENTRIES-1:0][MIX_SUM_W-1:0] bound,
      input logic [MIX_ENTRIES-1:0][LEN_W-1:0] lens, input logic [LEN_W-1:0] len_a);
    logic [DRAW_W+MIX_SUM_W-1:0] product;
    logic [       MIX_SUM_W-1:0] point;
    logic [           LEN_W-1:0] len;
    product = draw * total;
    point   = product[DRAW_W+:MIX_SUM_W];
    len     = len_a;
    for (int entry = MIX_ENTRIES - 1; entry >= 0; entry--) begin
      if (point < bound[entry]) begin
        len = lens[entry];
      end
    end
    return len;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
    return gen_ctrl[ENABLE_BIT];
  endfunction

  // What a refreshed row does to its stream
  typedef enum logic [1:0] {
    REFRESH_NONE,
    REFRESH_IDLE,
    REFRESH_FRESH,
    REFRESH_ADVANCE
  } refresh_e;

  // ABSOLUTE TIME
  localparam int WORD_TIME_CTRL = 14;
  localparam int EXT_START = 16;  // extension words X0 to X2
  localparam int EXT_STOP = 19;  // X3 and X4
  localparam int EXT_PERIOD = 21;  // X5 to X7
  localparam int TOD_W = $bits(tod_t);
  localparam int SKIP_W = 32;

  // Time-of-day fields of one stream row, cached for the key engine.
  typedef struct packed {
    logic absolute;  // mode 3
    logic start_at;
    logic stop_at;
    tod_t start;
    tod_t period;
    tod_t stop;
  } abs_cfg_t;

  function automatic abs_cfg_t abs_cfg_from_row(input logic [TBL_ROW_W-1:0] row);
    abs_cfg_t cfg;
    cfg.absolute    = (row_word(row, 0) [1:0] == MODE_ABSOLUTE);
    cfg.start_at    = row_word(row, WORD_TIME_CTRL) [0];
    cfg.stop_at     = row_word(row, WORD_TIME_CTRL) [1];
    cfg.start.sec   = row_word(row, EXT_START);
    cfg.start.ns    = row_word(row, EXT_START + 1);
    cfg.start.frac  = row_word(row, EXT_START + 2);
    cfg.stop.sec    = row_word(row, EXT_STOP);
    cfg.stop.ns     = row_word(row, EXT_STOP + 1);
    cfg.stop.frac   = '0;
    cfg.period.sec  = row_word(row, EXT_PERIOD);
    cfg.period.ns   = row_word(row, EXT_PERIOD + 1);
    cfg.period.frac = row_word(row, EXT_PERIOD + 2);
    return cfg;
  endfunction

  // Time-of-day sum in two stages: the carry-select terms, then the pick.
  typedef struct packed {
    logic [FRAC_W:0]  frac;
    logic [NS_W:0]    ns_plain;
    logic [NS_W:0]    ns_carry;
    logic [NS_W+1:0]  ns_plain_wrap;  // less one second, signed
    logic [NS_W+1:0]  ns_carry_wrap;
    logic [SEC_W-1:0] sec_plain;
    logic [SEC_W-1:0] sec_carry;
  } tod_sum_t;

  function automatic tod_sum_t tod_sum_terms(input tod_t a, input tod_t b);
    tod_sum_t sum;
    sum.frac          = {1'b0, a.frac} + {1'b0, b.frac};
    sum.ns_plain      = {1'b0, a.ns} + {1'b0, b.ns};
    sum.ns_carry      = {1'b0, a.ns} + {1'b0, b.ns} + 1'b1;
    sum.ns_plain_wrap = {2'b00, a.ns} + {2'b00, b.ns} - {2'b00, NS_PER_SEC};
    sum.ns_carry_wrap = {2'b00, a.ns} + {2'b00, b.ns} + 1'b1 - {2'b00, NS_PER_SEC};
    sum.sec_plain     = a.sec + b.sec;
    sum.sec_carry     = a.sec + b.sec + 1'b1;
    return sum;
  endfunction

  function automatic tod_t tod_sum_pick(input tod_sum_t sum);
    tod_t            result;
    logic            carry;
    logic [NS_W-1:0] ns;
    logic [NS_W+1:0] wrap;
    carry       = sum.frac[FRAC_W];
    ns          = carry ? sum.ns_carry[NS_W-1:0] : sum.ns_plain[NS_W-1:0];
    wrap        = carry ? sum.ns_carry_wrap : sum.ns_plain_wrap;
    result.frac = sum.frac[FRAC_W-1:0];
    if (!wrap[NS_W+1]) begin
      result.ns  = wrap[NS_W-1:0];
      result.sec = sum.sec_carry;
    end else begin
      result.ns  = ns;
      result.sec = sum.sec_plain;
    end
    return result;
  endfunction

  // Time-of-day order, seconds compared modulo 2^32: a is earlier than b.
  function automatic logic tod_earlier(input tod_t a, input tod_t b);
    logic [SEC_W-1:0] sec_diff;
    sec_diff = a.sec - b.sec;
    if (a.sec != b.sec) begin
      return sec_diff[SEC_W-1];
    end
    if (a.ns != b.ns) begin
      return a.ns < b.ns;
    end
    return a.frac < b.frac;
  endfunction

endpackage
