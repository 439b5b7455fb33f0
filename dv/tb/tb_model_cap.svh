// Capture part of the reference model: verdicts of each record and the ring they fill.

// VERDICTS OF ONE RECORD
class tb_rx_verdict;
  bit code_error;
  bit fcs_error;
  bit runt;
  bit oversize;
  bit sig_good;
  bit tracked;
  int length;
  int sig_stream;  // stream number of a good signature, -1 without one
  bit [31:0] sig_seq;
  bit [71:0] stamp_ns8;  // receive stamp, total nanoseconds with 8 fraction bits
  int stream;  // tracked stream, -1 otherwise
  bit in_order;
  bit lost;
  bit duplicate;
  bit reordered;
  bit late;
  bit range_error;

  // counters of the stream before the update
  bit [47:0] lost_before;
  bit [47:0] duplicate_before;
  bit [47:0] reordered_before;
  bit [47:0] late_before;
  bit [47:0] count_before;

  function new();
    sig_stream = -1;
    stream = -1;
  endfunction

  function void set_flags(tb_frame f, bit fcs, bit is_runt, bit is_oversize, bit good,
                          bit [71:0] stamp);
    code_error = f.code_error;
    fcs_error = fcs;
    runt = is_runt;
    oversize = is_oversize;
    sig_good = good;
    length = f.data.size();
    stamp_ns8 = stamp;
  endfunction

  function void keep_counters(tb_rx_state st);
    lost_before = st.lost;
    duplicate_before = st.duplicate;
    reordered_before = st.reordered;
    late_before = st.late;
    count_before = st.count;
  endfunction

  function void classify(tb_rx_state st, int tracked_stream);
    tracked = 1;
    stream = tracked_stream;
    lost = st.lost > lost_before;
    duplicate = st.duplicate != duplicate_before;
    reordered = st.reordered != reordered_before;
    late = st.late != late_before;
    in_order = !duplicate && !reordered && !late;
    range_error = st.count == count_before;
  endfunction
endclass

// CAPTURE CONSTANTS
localparam bit [19:0] REG_CAP_CMD = 20'h00200;
localparam bit [19:0] REG_CAP_STATUS = 20'h00204;
localparam bit [19:0] REG_CAP_SLICE = 20'h00208;
localparam bit [19:0] REG_CAP_PRE = 20'h0020C;
localparam bit [19:0] REG_CAP_POST = 20'h00210;
localparam bit [19:0] REG_CAP_TRIG_MASK = 20'h00214;
localparam bit [19:0] REG_CAP_MATCH_OFFSET = 20'h00218;
localparam bit [19:0] REG_CAP_MATCH_DATA = 20'h00220;
localparam bit [19:0] REG_CAP_MATCH_MASK = 20'h00230;
localparam bit [19:0] REG_CAP_TRIG_POS = 20'h00240;
localparam bit [19:0] REG_CAP_FIRST_POS = 20'h00244;
localparam bit [19:0] REG_CAP_WRITE_POS = 20'h00248;
localparam bit [19:0] REG_CAP_RECORDS = 20'h0024C;
localparam bit [19:0] REG_CAP_TRIG_INDEX = 20'h00250;
localparam bit [19:0] REG_CAP_SKIP_WORD = 20'h00254;
localparam bit [19:0] REG_CAP_SKIP_BUSY = 20'h00258;
localparam bit [19:0] CAP_RING_BASE = 20'h80000;
localparam int CAP_RING_BYTES = 65536;
localparam int CAP_HEADER_BYTES = 16;
localparam int CAP_SAFE_BYTES = 61440;  // the kept records are whole within this
localparam int CAP_HELD_RECORDS = 28;
localparam int CAP_HOLD_MIN_CYCLES = 12;  // header after the frame end at the port
localparam int CAP_HOLD_DUE_CYCLES = 24;
// With at most 28 headers waiting, one a cycle, a header is in no later than this after its
// frame ended, unless received frames and ring reads hold it
localparam int CAP_HOLD_MAX_CYCLES = CAP_HOLD_DUE_CYCLES + CAP_HELD_RECORDS;

localparam bit [31:0] CAP_CMD_ARM = 32'h1;
localparam bit [31:0] CAP_CMD_STOP = 32'h2;
localparam bit [31:0] CAP_CMD_TRIGGER = 32'h4;

localparam bit [31:0] CAP_ARMED = 32'h1;
localparam bit [31:0] CAP_TRIGGERED = 32'h2;
localparam bit [31:0] CAP_STOPPED = 32'h4;
localparam bit [31:0] CAP_WRAPPED = 32'h8;

typedef enum int {
  CAP_TRIG_FCS,
  CAP_TRIG_RUNT,
  CAP_TRIG_OVERSIZE,
  CAP_TRIG_CODE,
  CAP_TRIG_LOST,
  CAP_TRIG_DUPLICATE,
  CAP_TRIG_REORDERED,
  CAP_TRIG_LATE,
  CAP_TRIG_LAT_RANGE,
  CAP_TRIG_MATCH
} tb_cap_class_e;

localparam int SEQ_IN_ORDER = 0;
localparam int SEQ_REORDERED = 1;
localparam int SEQ_DUPLICATE = 2;
localparam int SEQ_LATE = 3;
localparam int SEQ_UNTRACKED = 4;
localparam int SEQ_NONE = 7;

// ONE RECORD
class tb_cap_record;
  int index;
  longint unsigned cycle;  // start of the frame at the receive port
  int column;
  int pos;
  int size;
  int length;
  int stored;
  longint unsigned end_cycle;  // receive word holding the byte that ends the frame
  bit maybe;  // kept or skipped, the bounds do not tell
  longint unsigned release_low;  // earliest and latest cycle its header goes into the ring
  longint unsigned release_high;
  bit [31:0] header[4];
  bit [9:0] classes;  // trigger classes it meets, match included
  tb_bytes_t data;  // header, slice and padding as laid in the ring
endclass

// CAPTURE UNIT
class tb_cap_model;
  // configuration registers and the copy taken by ARM
  bit [13:0] reg_slice;
  bit [10:0] reg_pre;
  bit [11:0] reg_post;
  bit [9:0] reg_trig_mask;
  bit [13:0] reg_match_offset;
  byte unsigned reg_match_data[16];
  byte unsigned reg_match_mask[16];
  int slice;
  int pre;
  int post;
  bit [9:0] trig_mask;
  int match_offset;
  byte unsigned match_data[16];
  byte unsigned match_mask[16];

  // state
  bit armed;
  bit triggered;
  bit stopped;
  bit wrapped;
  bit host_pending;
  int unsigned records;
  int unsigned trig_index;
  int trig_pos;
  int write_pos;
  longint unsigned bytes_written;
  int unsigned skip_word;  // always 0, kept for the register
  int unsigned skip_busy;  // frames surely skipped
  int unsigned unsure;  // frames in history that may have been skipped
  longint unsigned chain_low;  // release bounds of the newest surely kept and of any record
  longint unsigned chain_high;
  int unsigned second_in_word;  // records of frames that ended second in their receive word
  byte unsigned ring[CAP_RING_BYTES];
  tb_cap_record history[$];  // records since ARM
  int unsigned class_records[10];  // records of each trigger class, over the test
  int unsigned seq_records[8];  // records of each SEQ value, over the test
  longint last_end_word;  // receive word of the last frame end

  function new();
    whole_reset();
  endfunction

  function void whole_reset();
    reg_slice = 14'd16383;
    reg_pre = 0;
    reg_post = 0;
    reg_trig_mask = 0;
    reg_match_offset = 0;
    foreach (reg_match_data[i]) begin
      reg_match_data[i] = 0;
      reg_match_mask[i] = 0;
    end
    rx_reset();
  endfunction

  // Receive-path reset: idle, counts at 0, configuration kept
  function void rx_reset();
    clear_state();
    armed = 0;
    last_end_word = -1;
  endfunction

  function void clear_state();
    triggered = 0;
    stopped = 0;
    wrapped = 0;
    host_pending = 0;
    records = 0;
    trig_index = 0;
    trig_pos = 0;
    write_pos = 0;
    bytes_written = 0;
    skip_word = 0;
    skip_busy = 0;
    unsure = 0;
    chain_low = 0;
    chain_high = 0;
    history = {};
  endfunction

  // HOST COMMANDS
  function void arm();
    clear_state();
    slice = reg_slice;
    pre = reg_pre;
    post = reg_post;
    trig_mask = reg_trig_mask;
    match_offset = reg_match_offset;
    match_data = reg_match_data;
    match_mask = reg_match_mask;
    armed = 1;
  endfunction

  function void stop();
    if (!armed) return;
    armed   = 0;
    stopped = 1;
  endfunction

  function void host_trigger();
    if (armed && !triggered) host_pending = 1;
  endfunction

  function void command(bit [31:0] value);
    if (value[0]) arm();
    else begin
      if (value[1]) stop();
      if (value[2]) host_trigger();
    end
  endfunction

  // RECORD CONTENTS
  function bit pattern_matches(const ref tb_bytes_t data);
    for (int i = 0; i < 16; i++) begin
      if (match_mask[i] == 0) continue;
      if (match_offset + i >= data.size()) return 0;
      if ((data[match_offset+i] & match_mask[i]) != (match_data[i] & match_mask[i])) return 0;
    end
    return 1;
  endfunction

  static function int seq_class(tb_rx_verdict v);
    if (v.tracked) begin
      if (v.duplicate) return SEQ_DUPLICATE;
      if (v.reordered) return SEQ_REORDERED;
      if (v.late) return SEQ_LATE;
      return SEQ_IN_ORDER;
    end
    if (v.sig_good && v.sig_stream >= NUM_RX_STREAMS) return SEQ_UNTRACKED;
    return SEQ_NONE;
  endfunction

  function tb_cap_record make_record(tb_frame f, tb_rx_verdict v);
    tb_cap_record r = new();
    int length = f.data.size();
    longint unsigned total_ns = longint'(v.stamp_ns8 >> 8);
    bit lost = v.tracked && v.lost;
    bit lat_range = v.tracked && v.range_error;
    int seq_value = seq_class(v);
    r.length = length;
    r.cycle = f.cycle;
    r.column = f.column;
    r.stored = (length < slice) ? length : slice;
    r.size = CAP_HEADER_BYTES + int'(round_up8(longint'(r.stored)));
    r.header[0] = 32'(total_ns / NS_PER_SEC);
    r.header[1] = 32'(total_ns % NS_PER_SEC);
    r.header[2] = {1'b0, 1'b0, 14'(r.stored), lat_range, lost, 14'(length)};
    r.header[3] = {
      3'(seq_value),
      v.sig_good,
      v.code_error,
      v.oversize,
      v.runt,
      v.fcs_error,
      8'(v.stamp_ns8),
      v.sig_good ? 16'(v.sig_stream) : 16'd0
    };
    r.classes = {
      pattern_matches(f.data),
      lat_range,
      seq_value == SEQ_LATE,
      seq_value == SEQ_REORDERED,
      seq_value == SEQ_DUPLICATE,
      lost,
      v.code_error,
      v.oversize,
      v.runt,
      v.fcs_error
    };
    r.data = new[r.size];
    foreach (r.data[i]) r.data[i] = 0;
    for (int i = 0; i < r.stored; i++) r.data[CAP_HEADER_BYTES+i] = f.data[i];
    return r;
  endfunction

  function void lay(tb_cap_record r);
    for (int w = 0; w < 4; w++) for (int b = 0; b < 4; b++) r.data[4*w+b] = r.header[w][8*b+:8];
    for (int i = 0; i < r.size; i++) ring[(r.pos+i)%CAP_RING_BYTES] = r.data[i];
  endfunction

  // Ring offset of the receive word that holds the byte ending the frame
  static function longint end_word(tb_frame f);
    return (longint'(f.cycle) * WORD_BYTES + COLUMN_BYTES * f.column + 8 + f.data.size()) /
        WORD_BYTES;
  endfunction

  // Records that may still hold a place when a frame starts in cycle start
  function void held_bounds(longint unsigned start, output int low, output int high);
    low  = 0;
    high = 0;
    for (int r = history.size() - 1; r >= 0; r--) begin
      if (history[r].end_cycle + CAP_HOLD_MAX_CYCLES + 1000 < start) break;
      if (history[r].release_high >= start) high++;
      if (!history[r].maybe && history[r].release_low > start) low++;
    end
  endfunction

  // First record whose header may still be due at cycle
  function int first_due(longint unsigned cycle);
    int r = history.size();
    while (r > 0 && history[r-1].end_cycle + CAP_HOLD_MAX_CYCLES + 1000 >= cycle) r--;
    return r;
  endfunction

  // Headers due while a frame is received, its end word included, wait until after it and then
  // go in record order. At most 28 wait, so none goes later than 28 cycles after that.
  function void wait_for_frame(longint unsigned start, longint unsigned end_cycle);
    longint unsigned next = end_cycle + 1;
    for (int r = first_due(start); r < history.size(); r++) begin
      if (history[r].release_high < start || history[r].release_high > end_cycle) continue;
      history[r].release_high = next;
      if (next <= end_cycle + CAP_HELD_RECORDS) next++;
    end
    if (history.size() != 0 && chain_high < history[$].release_high)
      chain_high = history[$].release_high;
  endfunction

  // A ring read takes one cycle from the headers still due
  function void ring_read(longint unsigned cycle);
    for (int r = first_due(cycle); r < history.size(); r++)
      if (history[r].release_high >= cycle) history[r].release_high++;
    if (chain_high >= cycle) chain_high++;
  endfunction

  // RECORD ORDER
  function void receive(tb_frame f, tb_rx_verdict v);
    tb_cap_record r;
    longint word = end_word(f);
    bit ends_second = word == last_end_word;
    int held_low;
    int held_high;
    last_end_word = word;
    wait_for_frame(f.cycle, longint'(word));
    if (!armed) return;

    // a frame is skipped only when 28 records hold their places as it starts
    // frames of 64 bytes or more are never skipped, which the specification states as a bound
    held_bounds(f.cycle, held_low, held_high);
    if (f.data.size() >= 64) begin
      held_low  = 0;
      held_high = 0;
    end
    if (held_low >= CAP_HELD_RECORDS) begin
      skip_busy++;
      return;
    end
    if (ends_second) second_in_word++;
    r = make_record(f, v);
    r.end_cycle = longint'(word);
    if (held_high >= CAP_HELD_RECORDS) begin
      r.maybe = 1;
      unsure++;
    end

    // release bounds: in record order, 12 to 24 cycles after the end or one after the header
    // before it; a record that may not exist moves only the latest bound
    r.release_low = r.end_cycle + CAP_HOLD_MIN_CYCLES;
    if (!r.maybe) begin
      if (chain_low + 1 > r.release_low) r.release_low = chain_low + 1;
      chain_low = r.release_low;
    end
    r.release_high = r.end_cycle + CAP_HOLD_DUE_CYCLES;
    if (chain_high + 1 > r.release_high) r.release_high = chain_high + 1;
    if (r.release_high > r.end_cycle + CAP_HOLD_MAX_CYCLES)
      r.release_high = r.end_cycle + CAP_HOLD_MAX_CYCLES;
    chain_high = r.release_high;
    foreach (class_records[c]) if (r.classes[c]) class_records[c]++;
    seq_records[r.header[3][31:29]]++;
    r.index = int'(records);
    r.pos   = write_pos;
    if (!triggered && r.index >= pre && ((r.classes & trig_mask) != 0 || host_pending)) begin
      triggered = 1;
      host_pending = 0;
      trig_index = records;
      trig_pos = r.pos;
      r.header[2][30] = 1;
    end
    lay(r);
    history.push_back(r);
    records++;
    bytes_written += longint'(r.size);
    if (bytes_written >= CAP_RING_BYTES) wrapped = 1;
    write_pos = (write_pos + r.size) % CAP_RING_BYTES;
    if (triggered && records == trig_index + 1 + post) stop();
  endfunction

  // A STOP in traffic: the records kept are the first n since the ARM
  function void stop_after(int unsigned n);
    while (history.size() > n) void'(history.pop_back());
    records = n;
    bytes_written = 0;
    foreach (history[r]) bytes_written += longint'(history[r].size);
    write_pos = int'(bytes_written % CAP_RING_BYTES);
    wrapped = bytes_written >= CAP_RING_BYTES;
    armed = 0;
    stopped = 1;
  endfunction

  // An ARM in traffic: the first d frames the model took were not captured
  function void drop_first(int unsigned d);
    repeat (d) void'(history.pop_front());
    bytes_written = 0;
    foreach (history[r]) begin
      history[r].index = r;
      history[r].pos   = int'(bytes_written % CAP_RING_BYTES);
      bytes_written += longint'(history[r].size);
    end
    records   = history.size();
    write_pos = int'(bytes_written % CAP_RING_BYTES);
    wrapped   = bytes_written >= CAP_RING_BYTES;
  endfunction

  // A host trigger in traffic acted at record t: mark it and keep POST records after it
  function void trigger_at(int unsigned t);
    triggered = 1;
    host_pending = 0;
    trig_index = t;
    trig_pos = history[t].pos;
    history[t].header[2][30] = 1;
    lay(history[t]);
    if (history.size() >= t + 1 + post) begin
      stop_after(t + 1 + post);
      triggered = 1;
    end
  endfunction

  // Cycle of the receive word that holds the end of record r
  function longint unsigned end_cycle(int r);
    tb_cap_record record = history[r];
    return (record.cycle * WORD_BYTES + longint'(COLUMN_BYTES * record.column + 8 + record.length)) /
        WORD_BYTES;
  endfunction

  // STATUS AND THE KEPT RECORDS
  function bit [31:0] status();
    return {28'd0, wrapped, stopped, triggered, armed};
  endfunction

  function int first_index();
    if (triggered) return int'(trig_index) - pre;
    return (int'(records) > pre) ? int'(records) - pre : 0;
  endfunction

  function int first_pos();
    int first = first_index();
    if (first >= int'(records)) return write_pos;
    return history[first].pos;
  endfunction

  function int max_record_bytes(int max_length);
    int stored = (max_length < reg_slice) ? max_length : int'(reg_slice);
    return CAP_HEADER_BYTES + int'(round_up8(longint'(stored)));
  endfunction
endclass
