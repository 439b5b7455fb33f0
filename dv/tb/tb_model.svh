// Transaction-level reference model of the engine.

// STREAM CONFIGURATION
class tb_stream_cfg;
  bit [31:0] word[32];
  bit [31:0] ext[32];
  `include "tb_cfg_sched.svh"

  function tb_stream_cfg copy();
    tb_stream_cfg other = new();
    other.word = word;
    other.ext = ext;
    other.sched_ext = sched_ext;
    other.sched_ext_on = sched_ext_on;
    return other;
  endfunction

  function int mode();
    return int'(word[W_GEN_CTRL][1:0]);
  endfunction
  function int len_mode();
    return int'(word[W_GEN_CTRL][5:4]);
  endfunction
  function bit enable();
    return word[W_GEN_CTRL][8];
  endfunction
  function int len_a();
    return int'(word[W_LEN_A][13:0]);
  endfunction
  function int len_b();
    return int'(word[W_LEN_B][13:0]);
  endfunction
  function int len_step();
    return int'(word[W_LEN_STEP][13:0]);
  endfunction
  function longint unsigned gap();
    return 64'(word[W_GAP][23:0]);
  endfunction
  function longint unsigned period();
    return {16'd0, word[W_PERIOD_HI][15:0], word[W_PERIOD_LO]};
  endfunction
  function bit sig_en();
    return word[W_BLD_CTRL][0];
  endfunction
  function bit sig_from_end();
    return word[W_BLD_CTRL][1];
  endfunction
  function int payload();
    return int'(word[W_BLD_CTRL][3:2]);
  endfunction
  function bit fcs_err();
    return word[W_BLD_CTRL][4];
  endfunction
  function int tpl_base();
    return int'(word[W_TPL_BASE][10:0]);
  endfunction
  function int tpl_len();
    return int'(word[W_TPL_LEN][13:0]);
  endfunction
  function int sig_offset();
    return int'(word[W_SIG_OFFSET][13:0]);
  endfunction

  function void set_fixed_gap(int length, int gap_bytes);
    word[W_GEN_CTRL] = 32'h100;
    word[W_LEN_A] = length;
    word[W_LEN_B] = length;
    word[W_GAP] = gap_bytes;
  endfunction

  function void set_rate(longint unsigned period_bytes, int unsigned remainder,
                         int unsigned denominator, int length);
    word[W_GEN_CTRL] = 32'h101;
    word[W_LEN_A] = length;
    word[W_LEN_B] = length;
    word[W_PERIOD_LO] = period_bytes[31:0];
    word[W_PERIOD_HI] = {16'd0, period_bytes[47:32]};
    word[W_PERIOD_REM] = remainder;
    word[W_PERIOD_DEN] = denominator;
  endfunction

  // Frames per second as the specification programs them
  function void set_frame_rate(longint unsigned fps, int length);
    longint unsigned wire_bytes = 64'd12_500_000_000;
    set_rate(wire_bytes / fps, 32'(wire_bytes % fps), 32'(fps), length);
  endfunction

  // Extension words matter only to a stream with a modifier on
  function bit ext_used();
    for (int m = 0; m < NUM_MODIFIERS; m++) if (word[W_MOD_CTRL+m][1:0] != 0) return 1;
    foreach (ext[w]) if (ext[w] != 0) return 1;
    return 0;
  endfunction

  function void set_builder(bit signature, bit from_end, int payload_kind, int tpl_base_units,
                            int tpl_length, int offset, bit [30:0] seed, bit fcs_error = 0);
    word[W_BLD_CTRL] = {27'd0, fcs_error, 2'(payload_kind), from_end, signature};
    word[W_TPL_BASE] = tpl_base_units;
    word[W_TPL_LEN] = tpl_length;
    word[W_SIG_OFFSET] = offset;
    word[W_PRBS_SEED] = {1'b0, seed};
  endfunction
endclass

// EXPECTED TRANSMIT FRAME
class tb_tx_desc;
  int stream;
  int unsigned index;
  bit [31:0] seq;
  int len;
  longint unsigned key;
  bit floating;  // first key still unknown: taken from the first frame that is seen
  tb_stream_cfg cfg;
  bit [31:0] mod_state[NUM_MODIFIERS];  // modifier states r_k when mod_given, else from cfg and index
  bit mod_given;
  bit gated;  // waits for its time-of-day key
  bit [127:0] tod_key;
  bit tod_check;  // frame 0 of a timed start: its launch error is measured in time of day
  longint unsigned plan_cycle;
  bit droppable;  // its stream was stopped: sent only if released before the stop
endclass

// OBSERVED FRAME ON A WIRE
class tb_frame;
  tb_bytes_t data;
  longint unsigned start;  // schedule time of the start character
  longint unsigned cycle;
  int column;
  bit aborted;
  int gap;
  // channel bookkeeping
  bit corrupted;
  bit code_error;  // ended by an error character instead of a terminate
  bit cut;  // with code_error: ended by the next start instead, so it fills whole columns
  bit duplicated;
  bit reordered;
  int tx_index;

  function tb_frame copy();
    tb_frame other = new();
    other.data = data;
    other.start = start;
    other.cycle = cycle;
    other.column = column;
    other.aborted = aborted;
    other.gap = gap;
    other.corrupted = corrupted;
    other.code_error = code_error;
    other.cut = cut;
    other.duplicated = duplicated;
    other.reordered = reordered;
    other.tx_index = tx_index;
    return other;
  endfunction
endclass

// PER-STREAM ANALYZER STATE
class tb_rx_state;
  bit [31:0] expected;
  bit [63:0] window;
  int fill;
  bit [47:0] in_order;
  bit [47:0] lost;
  bit [47:0] reordered;
  bit [47:0] duplicate;
  bit [47:0] late;
  bit [47:0] count;
  bit [15:0] range_err;
  bit [39:0] lat_min;
  bit [39:0] lat_max;
  bit [63:0] lat_sum;
  bit [39:0] lat_last;
  bit has_last;
  bit [39:0] pdv_min;
  bit [39:0] pdv_max;
  bit [63:0] pdv_sum;
  bit touched;
  bit [39:0] hist[16];

  function void state_clear(bit [31:0] first_seq);
    expected = first_seq;
    window = '1;
    fill = 64;
    has_last = 0;
    lat_last = 0;
    count_clear();
    fill = 64;
    touched = 0;
  endfunction

  function void count_clear();
    in_order = 0;
    lost = 0;
    reordered = 0;
    duplicate = 0;
    late = 0;
    count = 0;
    range_err = 0;
    lat_min = '1;
    lat_max = 0;
    lat_sum = 0;
    pdv_min = '1;
    pdv_max = 0;
    pdv_sum = 0;
    fill = 0;
    foreach (hist[b]) hist[b] = 0;
  endfunction

  function tb_rx_state copy();
    tb_rx_state other = new();
    other.expected = expected;
    other.window = window;
    other.fill = fill;
    other.in_order = in_order;
    other.lost = lost;
    other.reordered = reordered;
    other.duplicate = duplicate;
    other.late = late;
    other.count = count;
    other.range_err = range_err;
    other.lat_min = lat_min;
    other.lat_max = lat_max;
    other.lat_sum = lat_sum;
    other.lat_last = lat_last;
    other.has_last = has_last;
    other.pdv_min = pdv_min;
    other.pdv_max = pdv_max;
    other.pdv_sum = pdv_sum;
    other.touched = touched;
    other.hist = hist;
    return other;
  endfunction
endclass

// LAST-SECOND PORT COUNTERS
// Every counted frame keeps the cycles in which the engine may count it: the start cycle at the
// transmit port, or from the end at the receive port to 64 cycles later for a record. A frame
// that a second tick may meet on either side widens the latched value to a range.
class tb_last_second;
  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } span_t;

  typedef struct {
    span_t span;
    bit receive;
    longint unsigned bytes;
  } frame_t;

  frame_t frames[$];
  span_t clears[$];
  string problem;  // why the values cannot be modelled, empty when they can

  function void reset();
    frames = {};
    clears = {};
  endfunction

  function void add(bit receive, longint unsigned first, longint unsigned last,
                    longint unsigned bytes);
    frame_t f;
    f.span.first = first;
    f.span.last = last;
    f.receive = receive;
    f.bytes = bytes;
    frames.push_back(f);
  endfunction

  // A record the model counted but the engine discarded
  function void drop_newest_record();
    for (int i = frames.size() - 1; i >= 0; i--) begin
      if (frames[i].receive) begin
        frames.delete(i);
        return;
      end
    end
  endfunction

  function void port_clear(span_t written);
    clears.push_back(written);
  endfunction

  // Cycles up to horizon whose seconds differ from those of the cycle before
  static function void ticks_of(tb_tod_model tod, longint unsigned horizon,
                                ref longint unsigned ticks[$]);
    bit [127:0] second = 128'(NS_PER_SEC) << 32;
    ticks = {};
    foreach (tod.epochs[i]) begin
      longint unsigned from = tod.epochs[i].cycle;
      longint unsigned to = (i + 1 < tod.epochs.size()) ? tod.epochs[i+1].cycle : horizon + 1;
      bit [127:0] value = tod.epochs[i].value;
      bit [127:0] inc = 128'(tod.epochs[i].inc);
      bit [127:0] boundary;
      if (from > horizon) break;
      if (i > 0 && from > 0 && value / second != tod.at(from - 1) / second) ticks.push_back(from);
      if (inc == 0) continue;
      boundary = (value / second + 1) * second;
      forever begin
        longint unsigned n = from + longint'((boundary - value + inc - 1) / inc);
        if (n >= to || n > horizon) break;
        ticks.push_back(n);
        boundary += second;
      end
    end
  endfunction

  // Ticks as spans: a time-of-day command still pending moves them within its window
  function bit tick_spans(tb_tod_model tod, longint unsigned horizon, ref span_t spans[$]);
    longint unsigned early[$];
    longint unsigned late[$];
    spans = {};
    if (!tod.pending) begin
      ticks_of(tod, horizon, early);
      late = early;
    end else begin
      tb_tod_model::epoch_t saved[$] = tod.epochs;
      bit [63:0] saved_inc = tod.base_inc;
      tod.apply(tod.pending_kind, tod.pending_first, tod.pending_a, tod.pending_b);
      ticks_of(tod, horizon, early);
      tod.epochs = saved;
      tod.base_inc = saved_inc;
      tod.apply(tod.pending_kind, tod.pending_last, tod.pending_a, tod.pending_b);
      ticks_of(tod, horizon, late);
      tod.epochs = saved;
      tod.base_inc = saved_inc;
      if (early.size() != late.size()) begin
        problem = "a pending time-of-day command leaves the number of second ticks open";
        return 0;
      end
    end
    foreach (early[i]) begin
      span_t t;
      t.first = (early[i] < late[i]) ? early[i] : late[i];
      t.last  = (early[i] < late[i]) ? late[i] : early[i];
      spans.push_back(t);
    end
    return 1;
  endfunction

  // Frames and bytes of each direction that fall from start to before tick
  function void count(span_t start, span_t tick, ref longint unsigned low[4],
                      ref longint unsigned high[4]);
    foreach (low[i]) begin
      low[i]  = 0;
      high[i] = 0;
    end
    foreach (frames[i]) begin
      int index = frames[i].receive ? 2 : 0;
      bit surely = frames[i].span.first >= start.last && frames[i].span.last < tick.first;
      bit maybe = frames[i].span.last >= start.first && frames[i].span.first < tick.last;
      if (surely) begin
        low[index]++;
        low[index+1] += frames[i].bytes;
      end
      if (maybe) begin
        high[index]++;
        high[index+1] += frames[i].bytes;
      end
    end
  endfunction

  // TX_FRAMES, TX_BYTES, RX_FRAMES and RX_BYTES_LAST_SEC of a snapshot taken in snap
  function bit expected(tb_tod_model tod, span_t snap, output longint unsigned low[4],
                        output longint unsigned high[4]);
    span_t ticks[$];
    int last_sure = -1;
    bit first_candidate = 1;
    problem = "";
    foreach (low[i]) begin
      low[i]  = 0;
      high[i] = 0;
    end
    if (!tick_spans(tod, snap.last, ticks)) return 0;
    foreach (ticks[j]) if (ticks[j].last < snap.first) last_sure = j;

    // no tick yet, or one that may still be ahead of the snapshot: nothing latched
    if (last_sure < 0) first_candidate = 0;

    for (int j = (last_sure < 0) ? 0 : last_sure; j < ticks.size(); j++) begin
      span_t start;
      longint unsigned range_low[4];
      longint unsigned range_high[4];
      bit cleared_after = 0;
      bit maybe_cleared = 0;
      if (j > last_sure && ticks[j].first > snap.last) break;

      // where the second before tick j began
      start.first = 0;
      start.last  = 0;
      if (j > 0) start = ticks[j-1];
      foreach (clears[c]) begin
        if (clears[c].first < ticks[j].first) begin
          if (clears[c].first > start.first) start.first = clears[c].first;
          if (clears[c].last > start.last) start.last = clears[c].last;
        end
        if (clears[c].last >= ticks[j].first && clears[c].first <= snap.last) begin
          maybe_cleared = 1;
          if (clears[c].first > ticks[j].last && clears[c].last < snap.first) cleared_after = 1;
        end
      end
      count(start, ticks[j], range_low, range_high);
      if (cleared_after) foreach (range_high[i]) range_high[i] = 0;
      if (maybe_cleared) foreach (range_low[i]) range_low[i] = 0;
      foreach (low[i]) begin
        if (first_candidate || range_low[i] < low[i]) low[i] = range_low[i];
        if (first_candidate || range_high[i] > high[i]) high[i] = range_high[i];
      end
      first_candidate = 0;
    end
    return 1;
  endfunction
endclass

class tb_model;
  tb_tod_model tod;
  tb_stream_cfg cfg[NUM_TX_STREAMS];
  byte unsigned template_mem[TEMPLATE_BYTES];
  int port_ipg;

  // analyzer configuration (active copy)
  bit [31:0] an_first_seq;
  int an_max_len;
  int an_sig_offset;

  tb_rx_state rx_state[NUM_RX_STREAMS];
  tb_rx_verdict verdict;  // flags and classes of the last record, for the capture model
  int unsigned rollover_frames;  // tracked frames whose stamps lie in different seconds
  int unsigned sig_split_one;  // good signatures with one byte in the next receive word
  bit [63:0] counter[PC_COUNT];
  bit [63:0] csum_skip;  // TX_CSUM_SKIP
  bit csum_used;  // a frame asked for the transport correction since the whole reset
  tb_csum_result csum;  // of the frame built last
  tb_last_second last_second;
  tb_an_model an;

  function new(tb_tod_model tod);
    this.tod = tod;
    an = new();
    an.owner = this;
    last_second = new();
    for (int s = 0; s < NUM_TX_STREAMS; s++) cfg[s] = new();
    for (int s = 0; s < NUM_RX_STREAMS; s++) rx_state[s] = new();
    whole_reset();
  endfunction

  function void whole_reset();
    port_ipg = 12;
    an_first_seq = 0;
    an_max_len = 9216;
    an_sig_offset = 0;
    foreach (counter[i]) counter[i] = 0;
    csum_skip = 0;
    csum_used = 0;
    last_second.reset();
    sched_reset();
    rx_state_clear();
    tod.reset();
    an.whole_reset();
  endfunction

  function void rx_state_clear();
    for (int s = 0; s < NUM_RX_STREAMS; s++) rx_state[s].state_clear(an_first_seq);
    an.stale = 1;
  endfunction

  function void rx_count_clear();
    for (int s = 0; s < NUM_RX_STREAMS; s++) rx_state[s].count_clear();
    an.stale = 1;
  endfunction

  `include "tb_model_sched.svh"

  // KEYS AND LENGTHS
  static function int clamp_len(int length);
    if (length < MIN_LEN) return MIN_LEN;
    if (length > MAX_LEN) return MAX_LEN;
    return length;
  endfunction

  // Frames j = 0 .. count-1 of one stream from its first key, the clamp assumed idle
  function void plan_stream(int stream, longint unsigned first_key, int count,
                            ref tb_tx_desc plan[$], input int unsigned first_index = 0);
    tb_stream_cfg c = cfg[stream].copy();
    longint unsigned key = first_key;
    longint unsigned acc = 0;
    int raw_len = c.len_a();
    if (sched_plans(c)) begin
      tb_sched_gen g = sched_start(stream, first_key, 0);
      g.j = first_index;
      for (int i = 0; i < first_index; i++) g.lfsr = len_advance(g.lfsr);
      void'(sched_plan(g, count, plan));
      return;
    end
    for (int j = 0; j < count; j++) begin
      tb_tx_desc d = new();
      d.stream = stream;
      d.index = first_index + j;
      d.seq = c.word[W_FIRST_SEQ] + 32'(first_index + j);
      d.len = clamp_len(raw_len);
      d.key = key & STIME_MASK;
      d.cfg = c;
      plan.push_back(d);
      if (c.mode() == 0) key = key + 8 + d.len + c.gap();
      else begin
        key = key + c.period();
        if (c.word[W_PERIOD_DEN] != 0) begin
          acc = acc + c.word[W_PERIOD_REM];
          if (acc >= c.word[W_PERIOD_DEN]) begin
            acc = acc - c.word[W_PERIOD_DEN];
            key = key + 1;
          end
        end
      end
      if (c.len_mode() == 1) begin
        if (raw_len + c.len_step() > c.len_b()) raw_len = c.len_a();
        else raw_len = raw_len + c.len_step();
      end
    end
  endfunction

  static function void sort_plan(ref tb_tx_desc plan[$]);
    plan.sort() with (item.key * 1024 + longint'(item.stream));
  endfunction

  // FRAME CONTENTS
  function int signature_pos(tb_stream_cfg c, int length);
    if (c.sig_from_end()) return length - 24 - c.sig_offset();
    return c.sig_offset();
  endfunction

  function bit signature_fits(tb_stream_cfg c, int length);
    int pos = signature_pos(c, length);
    return pos >= 0 && pos + SIGNATURE_BYTES <= length - 4;
  endfunction

  static function void put_signature(ref tb_bytes_t data, input int pos, input bit [31:0] sec,
                                     input bit [31:0] ns, input bit [15:0] stream,
                                     input bit [31:0] seq);
    bit [ 31:0] crc;
    bit [127:0] fields;
    fields = {sec, ns, stream, seq, 16'h5654};
    for (int i = 0; i < 16; i++) data[pos+i] = fields[127-8*i-:8];
    crc = crc32_of(data, pos, 16);
    for (int i = 0; i < 4; i++) data[pos+16+i] = crc[8*i+:8];
  endfunction

  static function void put_fcs(ref tb_bytes_t data, input bit invert);
    int length = data.size();
    bit [31:0] crc;
    crc = crc32_of(data, 0, length - 4);
    if (invert) crc = ~crc;
    for (int i = 0; i < 4; i++) data[length-4+i] = crc[8*i+:8];
  endfunction

  function tb_bytes_t build_frame(tb_tx_desc d, longint unsigned start, output bit sig_fit);
    tb_bytes_t data;
    tb_stream_cfg c = d.cfg;
    int length = d.len;
    int tpl_len = c.tpl_len();
    bit [30:0] prbs;
    tb_l3_layout layout;
    data = new[length];
    prbs = (c.word[W_PRBS_SEED][30:0] == 0) ? '1 : c.word[W_PRBS_SEED][30:0];
    for (int i = 0; i < length - 4; i++) begin
      if (i < tpl_len) data[i] = template_mem[(64*c.tpl_base()+i)%TEMPLATE_BYTES];
      else if (c.payload() == 1) begin
        byte unsigned value = 0;
        for (int b = 0; b < 8; b++) begin
          bit bit_out = prbs[30] ^ prbs[27];
          prbs = {prbs[29:0], bit_out};
          value[b] = bit_out;
        end
        data[i] = value;
      end else data[i] = 8'(i);
    end
    layout = l3_layout(c, data);
    build_header(d, data);
    sig_fit = 1;
    if (c.sig_en()) begin
      sig_fit = signature_fits(c, length);
      if (sig_fit) begin
        bit [31:0] sec;
        bit [31:0] ns;
        tod.tx_stamp(start / WORD_BYTES, int'((start % WORD_BYTES) / COLUMN_BYTES), sec, ns);
        put_signature(data, signature_pos(c, length), sec, ns, 16'(d.stream), d.seq);
      end
    end
    csum =
        transport_correct(c, layout, data, (c.sig_en() && sig_fit) ? signature_pos(c, length) : -1);
    put_fcs(data, c.fcs_err());
    return data;
  endfunction

  // RECEIVE RECORD AND ANALYZERS
  function void receive(tb_frame f, output bit tracked, output int stream_out);
    int length = f.data.size();
    bit fcs_error;
    bit runt;
    bit oversize;
    bit sig_good;
    int pos;
    verdict = new();
    tracked = 0;
    stream_out = -1;
    counter[PC_RX_FRAMES]++;
    counter[PC_RX_BYTES] += length;
    fcs_error = !f.code_error;
    if (length >= 4 && !f.code_error) begin
      bit [31:0] crc = crc32_of(f.data, 0, length - 4);
      fcs_error = crc != {f.data[length-1], f.data[length-2], f.data[length-3], f.data[length-4]};
    end
    runt = length < 64;
    oversize = length > an_max_len;
    if (f.code_error) counter[PC_RX_CODE_ERR]++;
    if (fcs_error) counter[PC_RX_FCS_ERR]++;
    if (runt) counter[PC_RX_RUNT]++;
    if (oversize) counter[PC_RX_OVERSIZE]++;
    sig_good = 0;
    pos = length - 4 - an_sig_offset - SIGNATURE_BYTES;
    if (!f.code_error && !fcs_error && !runt && length >= 24 + an_sig_offset) begin
      bit [31:0] crc = crc32_of(f.data, pos, 16);
      sig_good = f.data[pos+14] == 8'h56 && f.data[pos+15] == 8'h54 &&
          crc == {f.data[pos+19], f.data[pos+18], f.data[pos+17], f.data[pos+16]};
    end
    if (length >= 64 && !f.code_error && !fcs_error && !sig_good) counter[PC_RX_SIG_ERR]++;
    verdict.set_flags(f, fcs_error, runt, oversize, sig_good, tod.rx_stamp_ns8(f.cycle, f.column));
    if (sig_good) begin
      // signature across two receive words with one byte in the last
      int last_byte = COLUMN_BYTES * f.column + 8 + pos + SIGNATURE_BYTES - 1;
      if (last_byte % WORD_BYTES == 0) sig_split_one++;
    end
    if (length < 64 || !sig_good) return;
    begin
      int stream = {f.data[pos+8], f.data[pos+9]};
      bit [31:0] seq = {f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]};
      bit [31:0] tx_sec = {f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]};
      bit [31:0] tx_ns = {f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]};
      verdict.sig_stream = stream;
      verdict.sig_seq = seq;
      if (stream >= NUM_RX_STREAMS) begin
        counter[PC_RX_UNTRACKED]++;
        return;
      end
      tracked = 1;
      stream_out = stream;
      if (tod.rx_stamp_ns8(f.cycle, f.column) / 256 / NS_PER_SEC != 72'(tx_sec)) rollover_frames++;
      verdict.keep_counters(rx_state[stream]);
      // the first record after a clear takes the AN_FIRST_SEQ in force
      if (!rx_state[stream].touched) rx_state[stream].expected = an_first_seq;
      sequence_update(rx_state[stream], seq);
      latency_update(rx_state[stream], tod.rx_stamp_ns8(f.cycle, f.column), tx_sec, tx_ns);
      an.latency_record(rx_state[stream], tod.rx_stamp_ns8(f.cycle, f.column), tx_sec, tx_ns);
      verdict.classify(rx_state[stream], stream);
    end
  endfunction

  // A clear that took effect at a logged cut: the watched streams go back to the cut, are
  // cleared, and take the later records again.
  function void clear_at_cut(tb_an_checkpoint cut, bit state, bit counts);
    bit [63:0] counters[PC_COUNT] = counter;
    int unsigned rollovers = rollover_frames;
    int unsigned splits = sig_split_one;
    bit replay = 0;
    foreach (an.watch[i]) rx_state[an.watch[i]] = cut.streams[an.watch[i]].copy();
    if (state) rx_state_clear();
    if (counts) rx_count_clear();
    foreach (an.rx_log[i]) begin
      if (replay) begin
        bit tracked;
        int stream;
        receive(an.rx_log[i].frame, tracked, stream);
        foreach (an.watch[w]) an.rx_log[i].streams[an.watch[w]] = rx_state[an.watch[w]].copy();
      end
      if (an.rx_log[i] == cut) replay = 1;
    end
    counter = counters;
    rollover_frames = rollovers;
    sig_split_one = splits;
  endfunction

  static function void sequence_update(tb_rx_state st, bit [31:0] seq);
    int signed d;
    st.touched = 1;
    d = int'(seq - st.expected);
    if (d >= 0) begin
      st.in_order++;
      st.lost += 48'(d);
      st.expected = seq + 1;
      st.window = (d >= 63) ? 64'd1 : ((st.window << (d + 1)) | 64'd1);
      st.fill = (st.fill + d + 1 > 64) ? 64 : st.fill + d + 1;
    end else begin
      longint i = -longint'(d) - 1;
      if (i >= 64) st.late++;
      else if (st.window[i]) st.duplicate++;
      else if (i < st.fill) begin
        st.reordered++;
        st.window[i] = 1;
        st.lost--;
      end else begin
        st.late++;
        st.window[i] = 1;
      end
    end
  endfunction

  static function void latency_update(tb_rx_state st, bit [71:0] rx_ns8, bit [31:0] tx_sec,
                                      bit [31:0] tx_ns);
    longint signed latency;
    bit [39:0] value;
    latency = longint'(rx_ns8) - (longint'(tx_sec) * longint'(NS_PER_SEC) + longint'(tx_ns)) * 256;
    if (tx_ns >= NS_PER_SEC || latency < 0 || latency >= (longint'(1) << 40)) begin
      if (st.range_err != 16'hFFFF) st.range_err++;
      return;
    end
    value = 40'(latency);
    st.count++;
    if (value < st.lat_min) st.lat_min = value;
    if (value > st.lat_max) st.lat_max = value;
    st.lat_sum += 64'(value);
    if (st.has_last) begin
      bit [39:0] pdv = (value > st.lat_last) ? value - st.lat_last : st.lat_last - value;
      if (pdv < st.pdv_min) st.pdv_min = pdv;
      if (pdv > st.pdv_max) st.pdv_max = pdv;
      st.pdv_sum += 64'(pdv);
    end
    st.lat_last = value;
    st.has_last = 1;
  endfunction

  `include "tb_model_fbld.svh"
  `include "tb_model_l4.svh"
endclass
