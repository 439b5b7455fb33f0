// Analyzer model: latency edges and bins, port histograms, the per-stream snapshot.

// HISTOGRAM LAYOUT
localparam int LAT_BINS = 16;
localparam int LAT_EDGES = 15;
localparam int SIZE_BINS = 9;
localparam int GAP_BINS = 9;
localparam int PH_TX_SIZE = 16;  // counter index of the first transmit size bin
localparam int PH_RX_SIZE = 32;
localparam int PH_GAP = 48;
localparam int PH_LAST = 127;
localparam int SIZE_BIN_RUNT = 7;
localparam int SIZE_BIN_OVERSIZE = 8;
localparam int GAP_SATURATED = 65535;
localparam int RECORD_REACH_CYCLES = 64;  // frame end at the port to the record's completion

localparam bit [19:0] REG_AN_LAT_EDGE = 20'h01040;
localparam bit [19:0] REG_AN_RESERVED = 20'h0107C;
localparam bit [19:0] HIST_BASE = 20'h60000;

// Port histograms, with the counts they are judged against
class tb_port_hist;
  bit [63:0] tx_size[SIZE_BINS];
  bit [63:0] rx_size[SIZE_BINS];
  bit [63:0] gap[GAP_BINS];
  bit [63:0] tx_frames;
  bit [63:0] rx_frames;
  bit [63:0] counters[PC_COUNT];  // port counters of the model when the copy was taken

  function void clear();
    foreach (tx_size[i]) tx_size[i] = 0;
    foreach (rx_size[i]) rx_size[i] = 0;
    foreach (gap[i]) gap[i] = 0;
    tx_frames = 0;
    rx_frames = 0;
  endfunction

  function tb_port_hist copy();
    tb_port_hist other = new();
    other.tx_size = tx_size;
    other.rx_size = rx_size;
    other.gap = gap;
    other.tx_frames = tx_frames;
    other.rx_frames = rx_frames;
    other.counters = counters;
    return other;
  endfunction

  // Counter index i of the snapshot area, 16 to 127; -1 for a reserved index
  function int bin_of_index(int i, output bit [63:0] value);
    value = 0;
    if (i >= PH_TX_SIZE && i < PH_TX_SIZE + SIZE_BINS) value = tx_size[i-PH_TX_SIZE];
    else if (i >= PH_RX_SIZE && i < PH_RX_SIZE + SIZE_BINS) value = rx_size[i-PH_RX_SIZE];
    else if (i >= PH_GAP && i < PH_GAP + GAP_BINS) value = gap[i-PH_GAP];
    else return -1;
    return i;
  endfunction
endclass

// Per-stream state after one receive record, kept while a test looks for a snapshot's cut
class tb_an_checkpoint;
  bit [63:0] rx_frames;
  tb_frame frame;  // the record that ended here
  tb_rx_state streams[int];
  tb_port_hist hist;
endclass

class tb_an_model;
  tb_model owner;
  bit [31:0] edge_shadow[LAT_EDGES];
  bit [31:0] edge_active[LAT_EDGES];

  tb_port_hist hist;

  // receive gap: byte position on the receive wire after the last record's end
  bit rx_first;
  longint unsigned rx_end;

  // snapshot copy of every stream and of the port histograms
  tb_rx_state snap[NUM_RX_STREAMS];
  tb_port_hist snap_hist;
  bit snap_taken;
  bit stale;  // records or clears since the last snapshot

  // checkpoints by RX_FRAMES and TX_FRAMES, while a test watches some streams
  int watch[$];
  bit logging;
  tb_an_checkpoint rx_log[$];
  tb_port_hist tx_log[$];

  function new();
    hist = new();
    snap_hist = new();
    for (int s = 0; s < NUM_RX_STREAMS; s++) snap[s] = new();
    whole_reset();
  endfunction

  function void whole_reset();
    foreach (edge_shadow[i]) edge_shadow[i] = 0;
    foreach (edge_active[i]) edge_active[i] = 0;
    hist.clear();
    rx_first = 1;
    rx_end = 0;
    initial_snapshot(0);
    stale = 1;
    rx_log = {};
    tx_log = {};
  endfunction

  // Receive path reset: the decoder forgets the last frame, the snapshot reads as never taken
  function void rx_reset(bit [31:0] first_seq);
    rx_first = 1;
    initial_snapshot(first_seq);
    stale = 1;
  endfunction

  function void initial_snapshot(bit [31:0] first_seq);
    for (int s = 0; s < NUM_RX_STREAMS; s++) snap[s].state_clear(first_seq);
    snap_hist.clear();
    snap_taken = 0;
  endfunction

  function void commit();
    edge_active = edge_shadow;
  endfunction

  // BINS
  function int latency_bin(bit [39:0] latency);
    int b = 0;
    foreach (edge_active[i]) if (edge_active[i] <= latency[39:8]) b++;
    return b;
  endfunction

  static function int size_bin(int length, bit runt, bit oversize, int max_len);
    if (runt) return SIZE_BIN_RUNT;
    if (oversize) return SIZE_BIN_OVERSIZE;
    if (length <= 64) return 0;
    if (length <= 127) return 1;
    if (length <= 255) return 2;
    if (length <= 511) return 3;
    if (length <= 1023) return 4;
    if (length <= 1518) return 5;
    return 6;
  endfunction

  static function int gap_bin(int gap);
    if (gap <= 4) return 0;
    if (gap <= 19) return 1;
    if (gap <= 63) return 2;
    if (gap <= 255) return 3;
    if (gap <= 1023) return 4;
    if (gap <= 4095) return 5;
    if (gap <= 16383) return 6;
    if (gap < GAP_SATURATED) return 7;
    return 8;
  endfunction

  // RECORDS
  // Latency of a tracked record in 32.8 ns, valid as the latency statistics take it
  static function bit latency_of(bit [71:0] rx_ns8, bit [31:0] tx_sec, bit [31:0] tx_ns,
                                 output bit [39:0] value);
    longint signed latency;
    latency = longint'(rx_ns8) - (longint'(tx_sec) * longint'(NS_PER_SEC) + longint'(tx_ns)) * 256;
    value = 40'(latency);
    return !(tx_ns >= NS_PER_SEC || latency < 0 || latency >= (longint'(1) << 40));
  endfunction

  function void latency_record(tb_rx_state st, bit [71:0] rx_ns8, bit [31:0] tx_sec,
                               bit [31:0] tx_ns);
    bit [39:0] value;
    if (!latency_of(rx_ns8, tx_sec, tx_ns, value)) return;
    st.hist[latency_bin(value)]++;
  endfunction

  // Size and gap of every receive record, then a checkpoint if a test watches
  function void rx_record(tb_frame f, int max_len, tb_rx_state state[NUM_RX_STREAMS]);
    int length = f.data.size();
    longint unsigned start = longint'(f.cycle) * WORD_BYTES + longint'(f.column * COLUMN_BYTES);
    longint unsigned gap;
    gap = rx_first ? GAP_SATURATED : start - rx_end;
    if (gap > GAP_SATURATED) gap = GAP_SATURATED;
    rx_first = 0;
    rx_end = start + 8 + longint'(length);
    hist.rx_size[size_bin(length, length < 64, length > max_len, max_len)]++;
    hist.gap[gap_bin(int'(gap))]++;
    hist.rx_frames++;
    begin
      longint unsigned end_cycle = longint'(f.cycle) + (longint'(COLUMN_BYTES * f.column) + 8 +
                                                        longint'(length)) / WORD_BYTES;
      owner.last_second.add(1, end_cycle, end_cycle + RECORD_REACH_CYCLES, longint'(length));
    end
    stale = 1;
    if (logging) begin
      tb_an_checkpoint c = new();
      c.rx_frames = hist.rx_frames;
      c.frame = f;
      foreach (watch[i]) c.streams[watch[i]] = state[watch[i]].copy();
      c.hist = hist.copy();
      c.hist.counters = owner.counter;
      rx_log.push_back(c);
    end
  endfunction

  function void tx_frame(int length, longint unsigned start_cycle);
    owner.last_second.add(0, start_cycle, start_cycle, longint'(length));
    hist.tx_size[size_bin(length, length < 64, length > MAX_LEN, MAX_LEN)]++;
    hist.tx_frames++;
    if (logging) begin
      tb_port_hist c = hist.copy();
      c.counters = owner.counter;
      tx_log.push_back(c);
    end
  endfunction

  function void port_clear();
    hist.clear();
  endfunction

  // SNAPSHOT
  function void take_snapshot(tb_rx_state state[NUM_RX_STREAMS]);
    for (int s = 0; s < NUM_RX_STREAMS; s++) snap[s] = state[s].copy();
    snap_hist = hist.copy();
    snap_taken = 1;
    stale = 0;
  endfunction

  function void start_log(int streams[$], tb_rx_state state[NUM_RX_STREAMS]);
    tb_an_checkpoint c = new();
    watch = streams;
    logging = 1;
    rx_log = {};
    tx_log = {};
    c.rx_frames = hist.rx_frames;
    foreach (watch[i]) c.streams[watch[i]] = state[watch[i]].copy();
    c.hist = hist.copy();
    c.hist.counters = owner.counter;
    rx_log.push_back(c);
    tx_log.push_back(c.hist.copy());
  endfunction

  function void stop_log();
    logging = 0;
    rx_log = {};
    tx_log = {};
  endfunction

  // A PORT_CLEAR written with a SNAPSHOT: the receive side restarts at the record cut, the
  // transmit side at the frame cut, and the logs keep only what a later cut can name
  function void port_clear_at_cut(tb_an_checkpoint cut, tb_port_hist tx_cut);
    tb_an_checkpoint rx_kept[$];
    tb_port_hist tx_kept[$];
    bit after = 0;
    foreach (rx_log[i]) begin
      if (rx_log[i] == cut) after = 1;
      if (after) rx_kept.push_back(rx_log[i]);
    end
    after = 0;
    foreach (tx_log[i]) begin
      if (tx_log[i] == tx_cut) after = 1;
      if (after) tx_kept.push_back(tx_log[i]);
    end
    hist.counters = owner.counter;
    subtract(hist, cut.hist, tx_cut);
    owner.counter = hist.counters;
    for (int i = rx_kept.size() - 1; i >= 0; i--) begin
      rx_kept[i].rx_frames -= cut.hist.rx_frames;
      subtract(rx_kept[i].hist, cut.hist, tx_cut);
    end
    for (int i = tx_kept.size() - 1; i >= 0; i--) subtract(tx_kept[i], cut.hist, tx_cut);
    rx_log = rx_kept;
    tx_log = tx_kept;
  endfunction

  // The subtrahends are read before any object is changed: the cut itself is in the logs
  static function void subtract(tb_port_hist h, tb_port_hist rx_at, tb_port_hist tx_at);
    tb_port_hist rx_copy = rx_at.copy();
    tb_port_hist tx_copy = tx_at.copy();
    foreach (h.rx_size[b]) h.rx_size[b] -= rx_copy.rx_size[b];
    foreach (h.gap[b]) h.gap[b] -= rx_copy.gap[b];
    foreach (h.tx_size[b]) h.tx_size[b] -= tx_copy.tx_size[b];
    h.rx_frames -= rx_copy.rx_frames;
    h.tx_frames -= tx_copy.tx_frames;
    for (int i = PC_TX_FRAMES; i <= PC_TX_SIG_NOFIT; i++) h.counters[i] -= tx_copy.counters[i];
    for (int i = PC_RX_FRAMES; i <= PC_RX_UNTRACKED; i++) h.counters[i] -= rx_copy.counters[i];
  endfunction

  // Model state after the record that made RX_FRAMES equal rx_frames, or null
  function tb_an_checkpoint rx_cut(bit [63:0] rx_frames);
    foreach (rx_log[i]) if (rx_log[i].rx_frames == rx_frames) return rx_log[i];
    return null;
  endfunction

  function tb_port_hist tx_cut(bit [63:0] tx_frames);
    foreach (tx_log[i]) if (tx_log[i].tx_frames == tx_frames) return tx_log[i];
    return null;
  endfunction
endclass
