// Reference model of the sequence and latency analyzers and their stimulus.
package analyzer_model_pkg;
  import vt_pkg::*;

  localparam longint WINDOW_SIZE = 64;
  localparam longint NS_PER_SECOND = 64'd1_000_000_000;
  localparam longint LAT_LIMIT_NS = 64'd1 << 32;

  typedef logic [47:0] count_t;

  typedef struct packed {
    logic [SIG_SID_W-1:0] stream;
    seq_class_e           cls;
    logic [SEQ_W-1:0]     lost_added;
  } verdict_t;

  // SEQUENCE ANALYSIS
  class seq_model;
    logic [SEQ_W-1:0] first_seq;
    logic [SEQ_W-1:0] expected[RX_STREAMS];
    bit fresh[RX_STREAMS];  // no record since the last state clear
    logic [63:0] window[RX_STREAMS];
    int unsigned fill[RX_STREAMS];
    count_t in_order[RX_STREAMS];
    count_t lost[RX_STREAMS];
    count_t reordered[RX_STREAMS];
    count_t duplicate[RX_STREAMS];
    count_t late[RX_STREAMS];

    function new();
      first_seq = '0;
      state_clear();
    endfunction

    function void state_clear();
      for (int s = 0; s < RX_STREAMS; s++) begin
        expected[s] = first_seq;
        fresh[s] = 1'b1;
        window[s] = '1;
        fill[s] = int'(WINDOW_SIZE);
        in_order[s] = '0;
        lost[s] = '0;
        reordered[s] = '0;
        duplicate[s] = '0;
        late[s] = '0;
      end
    endfunction

    function void count_clear();
      for (int s = 0; s < RX_STREAMS; s++) begin
        fill[s] = 0;
        in_order[s] = '0;
        lost[s] = '0;
        reordered[s] = '0;
        duplicate[s] = '0;
        late[s] = '0;
      end
    endfunction

    function verdict_t record(rx_rec_t rec);
      verdict_t verdict;
      int s;
      int d;
      longint shift;
      longint i;

      verdict.stream = rec.stream;
      verdict.lost_added = '0;
      if (!rec.sig_ok) begin
        verdict.cls = SEQ_NONE;
        return verdict;
      end
      if (int'(rec.stream) >= RX_STREAMS) begin
        verdict.cls = SEQ_UNTRACKED;
        return verdict;
      end

      s = int'(rec.stream);
      // X takes the first sequence in force when the first record arrives.
      if (fresh[s]) begin
        expected[s] = first_seq;
        fresh[s] = 1'b0;
      end
      d = int'(rec.seq - expected[s]);
      if (d >= 0) begin
        verdict.cls = SEQ_IN_ORDER;
        verdict.lost_added = SEQ_W'(d);
        in_order[s] += 1;
        lost[s] += count_t'(d);
        expected[s] = rec.seq + 1;
        shift = longint'(d) + 1;
        window[s] = (shift >= WINDOW_SIZE) ? 64'd1 : ((window[s] << shift) | 64'd1);
        fill[s] = (longint'(fill[s]) + shift >= WINDOW_SIZE) ? int'(WINDOW_SIZE) :
            int'(longint'(fill[s]) + shift);
      end else begin
        i = -longint'(d) - 1;
        if (i < WINDOW_SIZE && window[s][i[5:0]]) begin
          verdict.cls = SEQ_DUPLICATE;
          duplicate[s] += 1;
        end else if (i < longint'(fill[s])) begin
          verdict.cls = SEQ_REORDERED;
          reordered[s] += 1;
          lost[s] -= 1;
          window[s][i[5:0]] = 1'b1;
        end else if (i < WINDOW_SIZE) begin
          verdict.cls = SEQ_LATE;
          late[s] += 1;
          window[s][i[5:0]] = 1'b1;
        end else begin
          verdict.cls = SEQ_LATE;
          late[s] += 1;
        end
      end
      return verdict;
    endfunction

    function logic [31:0] read_word(int s, int word);
      count_t count;
      case (word / 2)
        2: count = in_order[s];
        3: count = lost[s];
        4: count = reordered[s];
        5: count = duplicate[s];
        6: count = late[s];
        default: count = '0;
      endcase
      case (word)
        0: return fresh[s] ? first_seq : expected[s];
        1: return window[s][31:0];
        2: return window[s][63:32];
        3: return 32'(fill[s]);
        14, 15: return '0;
        default: return (word % 2 == 1) ? 32'(count[47:32]) : count[31:0];
      endcase
    endfunction
  endclass

  // LATENCY AND DELAY VARIATION
  class lat_model;
    count_t count[RX_STREAMS];
    logic [15:0] range_err[RX_STREAMS];
    logic [39:0] lat_min[RX_STREAMS];
    logic [39:0] lat_max[RX_STREAMS];
    logic [63:0] lat_sum[RX_STREAMS];
    logic [39:0] lat_last[RX_STREAMS];
    bit has_last[RX_STREAMS];
    logic [39:0] pdv_min[RX_STREAMS];
    logic [39:0] pdv_max[RX_STREAMS];
    logic [63:0] pdv_sum[RX_STREAMS];
    logic [39:0] hist[RX_STREAMS][16];
    logic [31:0] edges[15];
    int unsigned bin_hits[16];
    int unsigned valid_samples;
    int unsigned range_errors;

    function new();
      state_clear();
      foreach (edges[i]) edges[i] = '0;
      foreach (bin_hits[b]) bin_hits[b] = 0;
      valid_samples = 0;
      range_errors  = 0;
    endfunction

    function void state_clear();
      count_clear();
      for (int s = 0; s < RX_STREAMS; s++) begin
        lat_last[s] = '0;
        has_last[s] = 1'b0;
      end
    endfunction

    function void count_clear();
      for (int s = 0; s < RX_STREAMS; s++) begin
        count[s] = '0;
        range_err[s] = '0;
        lat_min[s] = '1;
        lat_max[s] = '0;
        lat_sum[s] = '0;
        pdv_min[s] = '1;
        pdv_max[s] = '0;
        pdv_sum[s] = '0;
        for (int b = 0; b < 16; b++) hist[s][b] = '0;
      end
    endfunction

    // Bin of a latency: the number of edges at or below its whole nanoseconds
    function int bin_of(logic [39:0] lat);
      int bin;
      bin = 0;
      foreach (edges[i]) begin
        if (edges[i] <= lat[39:8]) bin++;
      end
      return bin;
    endfunction

    // Latency per the borrow rule, -1 when invalid.
    static function longint latency_ns(rx_rec_t rec);
      longint ds;
      longint dn;
      longint lat;
      logic [31:0] sec_diff;

      sec_diff = rec.rx_ts.sec - rec.tx_ts.sec;
      ds = longint'($signed(sec_diff));
      dn = longint'(rec.rx_ts.ns) - longint'(rec.tx_ts.ns);
      if (dn < 0) begin
        dn += NS_PER_SECOND;
        ds -= 1;
      end
      lat = ds * NS_PER_SECOND + dn;
      if (longint'(rec.tx_ts.ns) >= NS_PER_SECOND || lat < 0 || lat >= LAT_LIMIT_NS) begin
        return -1;
      end
      return lat;
    endfunction

    function void record(rx_rec_t rec);
      int s;
      longint lat_ns;
      logic [39:0] lat;
      logic [39:0] variation;

      if (!rec.sig_ok || int'(rec.stream) >= RX_STREAMS) begin
        return;
      end
      s = int'(rec.stream);
      lat_ns = latency_ns(rec);
      if (lat_ns < 0) begin
        range_errors++;
        if (range_err[s] != 16'hFFFF) begin
          range_err[s] += 1;
        end
        return;
      end

      valid_samples++;
      lat = {lat_ns[31:0], rec.rx_ts.frac};
      count[s] += 1;
      if (lat < lat_min[s]) lat_min[s] = lat;
      if (lat > lat_max[s]) lat_max[s] = lat;
      lat_sum[s] += 64'(lat);
      if (has_last[s]) begin
        variation = (lat >= lat_last[s]) ? lat - lat_last[s] : lat_last[s] - lat;
        if (variation < pdv_min[s]) pdv_min[s] = variation;
        if (variation > pdv_max[s]) pdv_max[s] = variation;
        pdv_sum[s] += 64'(variation);
      end
      lat_last[s] = lat;
      has_last[s] = 1'b1;
      hist[s][bin_of(lat)] += 1;
      bin_hits[bin_of(lat)]++;
    endfunction

    // Word w of a stream's histogram window: bin w/2, low word first
    function logic [31:0] read_bin_word(int s, int word);
      logic [39:0] value;
      value = hist[s][word/2];
      return (word % 2 == 1) ? 32'(value[39:32]) : value[31:0];
    endfunction

    function logic [31:0] read_word(int s, int word);
      logic [63:0] value;
      case (word)
        16: return count[s][31:0];
        17: return {range_err[s], count[s][47:32]};
        18, 19: value = 64'(lat_min[s]);
        20, 21: value = 64'(lat_max[s]);
        22, 23: value = lat_sum[s];
        24, 25: value = 64'(lat_last[s]);
        26, 27: value = 64'(pdv_min[s]);
        28, 29: value = 64'(pdv_max[s]);
        default: value = pdv_sum[s];
      endcase
      return (word % 2 == 1) ? value[63:32] : value[31:0];
    endfunction
  endclass

  // STIMULUS
  // Per-stream sequence source with losses, reordering, duplicates and
  // late frames.
  class seq_source;
    logic [SEQ_W-1:0] next_seq[RX_STREAMS];
    logic [SEQ_W-1:0] held[RX_STREAMS][$];
    int unsigned disorder;  // percent of frames that are not plain in order

    function new();
      disorder = 30;
      restart('0);
    endfunction

    function void restart(logic [SEQ_W-1:0] first);
      for (int s = 0; s < RX_STREAMS; s++) begin
        next_seq[s] = first;
        held[s].delete();
      end
    endfunction

    function logic [SEQ_W-1:0] next(int s);
      logic [SEQ_W-1:0] value;
      int unsigned choice;
      int unsigned pick;

      choice = $urandom_range(0, 999);
      if (choice >= disorder * 10) begin
        value = next_seq[s];
        next_seq[s] += 1;
        return value;
      end
      choice = $urandom_range(0, 99);
      if (choice < 20) begin
        next_seq[s] += $urandom_range(1, 3);
      end else if (choice < 25) begin
        next_seq[s] += $urandom_range(60, 300);
      end else if (choice < 27) begin
        next_seq[s] += $urandom_range(1 << 20, 1 << 30);
      end else if (choice < 50) begin
        held[s].push_back(next_seq[s]);
        next_seq[s] += 1;
      end else if (choice < 72) begin
        if (held[s].size() > 0) begin
          pick  = $urandom_range(0, held[s].size() - 1);
          value = held[s][pick];
          held[s].delete(pick);
          return value;
        end
      end else if (choice < 90) begin
        return next_seq[s] - 1 - $urandom_range(0, 8);
      end else begin
        return next_seq[s] - 64 + 1 - $urandom_range(0, 200);
      end
      value = next_seq[s];
      next_seq[s] += 1;
      return value;
    endfunction
  endclass

  // Stamps through a channel of random delay. A few records get stamps whose
  // latency is out of range.
  class stamp_source;
    int unsigned invalid_percent;
    logic [SEC_W-1:0] base_sec;

    function new();
      invalid_percent = 3;
      base_sec = 32'd1000;
    endfunction

    function void make(output ts_t tx, output rx_ts_t rx);
      ts_t rx_whole;
      longint delay;
      longint total;
      int unsigned choice;

      choice = $urandom_range(0, 99);
      tx.sec = base_sec + $urandom_range(0, 3);
      if (choice < 10) begin
        tx.sec = 32'hFFFF_FFFF;
      end
      tx.ns = $urandom_range(0, 999_999_999);
      if (choice >= 10 && choice < 25) begin
        tx.ns = 999_999_999 - $urandom_range(0, 2000);
      end

      choice = $urandom_range(0, 99);
      if (choice < 70) begin
        delay = longint'($urandom_range(100, 20_000));
      end else if (choice < 90) begin
        delay = longint'($urandom_range(0, 3_000_000));
      end else begin
        delay = longint'($urandom) + longint'($urandom_range(0, 1));
      end
      if ($urandom_range(0, 99) < invalid_percent) begin
        choice = $urandom_range(0, 3);
        if (choice == 0) begin
          delay = -longint'($urandom_range(1, 32'd3_000_000_000));
        end else if (choice == 1) begin
          delay = LAT_LIMIT_NS + longint'($urandom_range(0, 1_000_000_000));
        end else if (choice == 2) begin
          delay = longint'($urandom_range(0, 10_000));
          tx.ns = $urandom_range(1_000_000_000, 32'hFFFF_FFFF);
        end else begin
          delay = longint'($urandom_range(0, 10)) * NS_PER_SECOND;
        end
      end

      total = longint'(tx.sec) * NS_PER_SECOND + longint'(tx.ns) + delay;
      rx_whole.sec = SEC_W'(total / NS_PER_SECOND);
      rx_whole.ns = NS_W'(total % NS_PER_SECOND);
      if (longint'(tx.ns) >= NS_PER_SECOND) begin
        rx_whole.ns = $urandom_range(0, 999_999_999);
      end
      rx.sec  = rx_whole.sec;
      rx.ns   = rx_whole.ns;
      rx.frac = 8'($urandom);
    endfunction
  endclass

endpackage
