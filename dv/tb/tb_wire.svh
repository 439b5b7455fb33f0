// Transmit monitor and the channel that loops frames back to the receive port.

virtual class tb_frame_sink;
  pure virtual function void put(tb_frame f);
endclass

// TRANSMIT MONITOR
class tb_tx_monitor;
  typedef enum int {
    HUNT,
    PREAMBLE,
    DATA
  } state_e;

  tb_frame_sink sinks[$];
  state_e state;
  int preamble_count;
  byte unsigned buffer[$];
  longint unsigned start_cycle;
  int start_column;
  int unsigned frames;
  int unsigned aborted;
  int unsigned rule_errors;
  longint unsigned first_start;
  longint unsigned last_end;
  bit seen_frame;
  bit word_error;  // one report a word

  function new();
    reset();
  endfunction

  function void reset();
    state = HUNT;
    buffer = {};
    seen_frame = 0;
  endfunction

  function void rule_error(longint unsigned n, int i, string message);
    word_error = 1;
    rule_errors++;
    tb_report::error($sformatf("[tx-mii] cycle %0d byte %0d: %s", n, i, message));
  endfunction

  function void emit(longint unsigned n, int i, bit was_aborted);
    tb_frame f = new();
    f.data = new[buffer.size()];
    foreach (buffer[b]) f.data[b] = buffer[b];
    f.cycle = start_cycle;
    f.column = start_column;
    f.start = (start_cycle * WORD_BYTES + longint'(start_column * COLUMN_BYTES)) & STIME_MASK;
    f.aborted = was_aborted;
    buffer = {};
    if (was_aborted) aborted++;
    else begin
      frames++;
      if (!seen_frame) first_start = f.start;
      seen_frame = 1;
      last_end   = n * WORD_BYTES + longint'(i);
    end
    foreach (sinks[s]) sinks[s].put(f);
  endfunction

  // One word of the transmit port in cycle n; in_reset when the whole block was in reset
  function void sample (longint unsigned n, bit [255:0] data, bit [31:0] ctrl, bit in_reset);
    bit all_idle;
    bit all_error;
    all_idle  = (ctrl == '1) && (data == {32{CH_IDLE}});
    all_error = (ctrl == '1) && (data == {32{CH_ERROR}});
    if (all_error) begin
      if (state == HUNT) rule_error(n, 0, "error word outside a frame");
      else emit(n, 0, 1);
      state = HUNT;
      return;
    end
    if (in_reset && !all_idle) begin
      rule_error(n, 0, $sformatf(
                 "word during reset is not idle (ctrl 0x%08x, data 0x%016x...)", ctrl, data[63:0]));
      return;
    end
    if (state == HUNT && all_idle) return;
    if (state == DATA && ctrl == '0) begin
      for (int i = 0; i < WORD_BYTES; i++) buffer.push_back(data[8*i+:8]);
      return;
    end
    word_error = 0;
    for (int i = 0; i < WORD_BYTES && !word_error; i++) begin
      byte unsigned value = data[8*i+:8];
      bit is_ctrl = ctrl[i];
      case (state)
        HUNT: begin
          if (is_ctrl && value == CH_START) begin
            if (i % COLUMN_BYTES != 0) rule_error(n, i, "start outside lane 0");
            state = PREAMBLE;
            preamble_count = 0;
            start_cycle = n;
            start_column = i / COLUMN_BYTES;
          end else if (!(is_ctrl && value == CH_IDLE))
            rule_error(n, i, $sformatf("byte 0x%02x ctrl %0d outside a frame", value, is_ctrl));
        end
        PREAMBLE: begin
          if (is_ctrl) rule_error(n, i, "control character in the preamble");
          else if (preamble_count < 6 && value != PREAMBLE_BYTE)
            rule_error(n, i, "bad preamble byte");
          else if (preamble_count == 6 && value != SFD_BYTE) rule_error(n, i, "bad SFD");
          preamble_count++;
          if (preamble_count == 7) state = DATA;
        end
        default: begin
          if (!is_ctrl) buffer.push_back(value);
          else if (value == CH_TERM) begin
            emit(n, i, 0);
            state = HUNT;
          end else begin
            rule_error(n, i, $sformatf("control 0x%02x inside a frame", value));
            buffer = {};
            state  = HUNT;
          end
        end
      endcase
    end
  endfunction
endclass

// CHANNEL
class tb_channel extends tb_frame_sink;
  int delay_columns;
  int drop_permille;
  int duplicate_permille;
  int reorder_permille;
  int corrupt_permille;
  int truncate_permille;  // cut to a runt of 24 to 63 bytes
  int code_error_permille;  // ended early by an error character
  int skew_permille;  // transmit stamp out of the latency range
  int untrack_permille;  // stream number of 1,024 or more
  bit spread_streams;  // maps tx stream s, sequence q to rx stream s + 256 * (q % 4), sequence q / 4
  int sig_offset;  // AN_SIG_OFFSET used to find the signature for spreading
  bit check_exact;  // all rates zero: output must equal the delayed transmit words

  tb_frame pending[$];
  tb_frame held;
  tb_frame parked;  // held until released by the test
  bit park_next;
  int unsigned parked_count;
  tb_frame sent[$];  // frames in the order put on the receive wire
  int unsigned dropped;
  int unsigned duplicated;
  int unsigned reordered;
  int unsigned corrupted;
  int unsigned truncated;
  int unsigned code_errors;
  int unsigned skewed;
  int unsigned untracked;
  int unsigned placed_late;
  int unsigned tx_seen;

  // encoder
  byte unsigned out_data[$];
  bit out_ctrl[$];
  longint unsigned last_term_column;
  bit any_sent;

  // raw copy for the exactness check
  bit [71:0] raw_columns[$];
  longint unsigned raw_first_column;
  bit raw_started;
  int unsigned exact_mismatches;

  function new();
    delay_columns = 64;
    reset();
  endfunction

  function void reset();
    pending = {};
    held = null;
    out_data = {};
    out_ctrl = {};
    any_sent = 0;
    raw_columns = {};
    raw_started = 0;
  endfunction

  function void set_rates(int drop, int duplicate, int reorder, int corrupt);
    drop_permille = drop;
    duplicate_permille = duplicate;
    reorder_permille = reorder;
    corrupt_permille = corrupt;
  endfunction

  function bit roll(int permille);
    return permille > 0 && $urandom_range(999) < permille;
  endfunction

  // Finds a good signature where the analyzer looks for it; returns its position or -1
  function int signature_at(tb_frame f);
    int length = f.data.size();
    int pos = length - 4 - sig_offset - SIGNATURE_BYTES;
    bit [31:0] crc;
    if (pos < 0) return -1;
    crc = crc32_of(f.data, pos, 16);
    if (crc != {f.data[pos+19], f.data[pos+18], f.data[pos+17], f.data[pos+16]}) return -1;
    return pos;
  endfunction

  function void rewrite_signature(tb_frame f, int pos, bit [31:0] sec, bit [31:0] ns,
                                  bit [15:0] stream, bit [31:0] seq);
    tb_model::put_signature(f.data, pos, sec, ns, stream, seq);
    tb_model::put_fcs(f.data, 0);
  endfunction

  function void spread(tb_frame f);
    int pos = signature_at(f);
    bit [15:0] stream;
    bit [31:0] seq;
    if (pos < 0) return;
    stream = {f.data[pos+8], f.data[pos+9]};
    seq = {f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]};
    if (stream >= NUM_TX_STREAMS) return;
    rewrite_signature(f, pos, {f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]}, {
                      f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]},
                      stream + 16'(NUM_TX_STREAMS * seq[1:0]), seq >> 2);
  endfunction

  // Moves the transmit stamp out of range: a second later, or nanoseconds past 10^9
  function void skew(tb_frame f);
    int pos = signature_at(f);
    bit [31:0] sec;
    bit [31:0] ns;
    if (pos < 0) return;
    sec = {f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]};
    ns  = {f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]};
    if ($urandom_range(1)) sec = sec + 1;
    else ns = 32'd1_000_000_000 + 32'($urandom_range(100));
    rewrite_signature(f, pos, sec, ns, {f.data[pos+8], f.data[pos+9]}, {
                      f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]});
    skewed++;
  endfunction

  // Gives the signature a stream number of 1,024 or more
  function void untrack(tb_frame f);
    int pos = signature_at(f);
    if (pos < 0) return;
    rewrite_signature(f, pos, {f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]}, {
                      f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]},
                      16'(NUM_RX_STREAMS + $urandom_range(60000)), {
                      f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]});
    untracked++;
  endfunction

  virtual function void put(tb_frame f);
    tb_frame g;
    if (f.aborted) return;
    g = f.copy();
    g.tx_index = tx_seen++;
    g.start = f.start / COLUMN_BYTES + delay_columns;  // target column
    if (spread_streams) spread(g);
    if (roll(drop_permille)) begin
      dropped++;
      return;
    end
    if (roll(skew_permille)) skew(g);
    if (roll(untrack_permille)) untrack(g);
    if (roll(truncate_permille)) begin
      g.data = new[$urandom_range(24, 63)] (g.data);
      truncated++;
    end else if (roll(code_error_permille)) begin
      g.data = new[$urandom_range(1, g.data.size() - 1)] (g.data);
      g.code_error = 1;
      code_errors++;
    end
    if (roll(corrupt_permille)) begin
      int b = $urandom_range(g.data.size() - 1);
      int bit_index = $urandom_range(7);
      g.data[b][bit_index] = ~g.data[b][bit_index];
      g.corrupted = 1;
      corrupted++;
    end
    if (park_next) begin
      park_next = 0;
      parked = g;
      parked_count++;
      return;
    end
    if (held == null && roll(reorder_permille)) begin
      g.reordered = 1;
      held = g;
      reordered++;
      return;
    end
    pending.push_back(g);
    if (held != null) begin
      pending.push_back(held);
      held = null;
    end
    if (roll(duplicate_permille)) begin
      tb_frame copy = g.copy();
      copy.duplicated = 1;
      pending.push_back(copy);
      duplicated++;
    end
  endfunction

  function void release_parked();
    if (parked != null) pending.push_back(parked);
    parked = null;
  endfunction

  function void flush_held();
    if (held != null) pending.push_back(held);
    held = null;
  endfunction

  function void raw_word(longint unsigned n, bit [255:0] data, bit [31:0] ctrl);
    if (!check_exact) return;
    if (!raw_started) begin
      raw_first_column = 4 * n;
      raw_started = 1;
    end
    for (int k = 0; k < 4; k++) raw_columns.push_back({ctrl[8*k+:8], data[64*k+:64]});
  endfunction

  function bit busy();
    return pending.size() != 0 || out_data.size() != 0 || held != null;
  endfunction

  // Word for the receive port in cycle n
  function void drive(longint unsigned n, output bit [255:0] data, output bit [31:0] ctrl);
    for (int k = 0; k < 4; k++) begin
      longint unsigned column = 4 * n + k;
      if (out_data.size() == 0 && pending.size() != 0 && pending[0].start <= column &&
          (!any_sent || column > last_term_column)) begin
        tb_frame f = pending.pop_front();
        if (f.start < column) placed_late++;
        f.cycle  = n;
        f.column = k;
        sent.push_back(f);
        out_data.push_back(CH_START);
        out_ctrl.push_back(1);
        repeat (6) begin
          out_data.push_back(PREAMBLE_BYTE);
          out_ctrl.push_back(0);
        end
        out_data.push_back(SFD_BYTE);
        out_ctrl.push_back(0);
        foreach (f.data[b]) begin
          out_data.push_back(f.data[b]);
          out_ctrl.push_back(0);
        end
        if (!f.cut) begin
          out_data.push_back(f.code_error ? CH_ERROR : CH_TERM);
          out_ctrl.push_back(1);
        end
      end
      for (int b = 0; b < COLUMN_BYTES; b++) begin
        if (out_data.size() != 0) begin
          data[64*k+8*b+:8] = out_data.pop_front();
          ctrl[8*k+b] = out_ctrl.pop_front();
          if (out_data.size() == 0) begin
            last_term_column = column;
            any_sent = 1;
          end
        end else begin
          data[64*k+8*b+:8] = CH_IDLE;
          ctrl[8*k+b] = 1'b1;
        end
      end
      if (check_exact && raw_started && column >= raw_first_column + delay_columns) begin
        bit [71:0] seen = {ctrl[8*k+:8], data[64*k+:64]};
        while (raw_columns.size() != 0 && raw_first_column + delay_columns < column) begin
          void'(raw_columns.pop_front());
          raw_first_column++;
        end
        if (raw_columns.size() != 0 && raw_first_column + delay_columns == column) begin
          if (raw_columns[0][63:0] != {8{CH_ERROR}} && raw_columns[0] != seen) begin
            exact_mismatches++;
            tb_report::error(
                $sformatf("[channel] column %0d differs from the delayed transmit column", column));
          end
        end
      end
    end
  endfunction
endclass
