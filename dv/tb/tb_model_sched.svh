  // SCHEDULER MODES
  int mix_len[MIX_ENTRIES];  // active mix table
  int mix_weight[MIX_ENTRIES];
  bit [31:0] abs_skips[NUM_TX_STREAMS];  // ABS_SKIP_COUNT of each stream

  function void sched_reset();
    foreach (mix_len[i]) begin
      mix_len[i] = MIX_RESET_LEN[i];
      mix_weight[i] = 1;
    end
    foreach (abs_skips[s]) abs_skips[s] = 0;
  endfunction

  // Modes and length modes that the plan of the first release does not cover
  static function bit sched_plans(tb_stream_cfg c);
    return c.mode() >= 2 || c.len_mode() >= 2 || c.start_at() || c.stop_at();
  endfunction

  // Length generator: 16 steps of x^32 + x^22 + x^2 + x + 1 for every frame
  static function bit [31:0] len_advance(bit [31:0] g);
    for (int i = 0; i < 16; i++) begin
      bit feedback = g[31] ^ g[21] ^ g[1] ^ g[0];
      g = {g[30:0], feedback};
    end
    return g;
  endfunction

  function int draw_len(tb_stream_cfg c, bit [15:0] u, int stepped);
    int length = (c.len_mode() == 1) ? stepped : c.len_a();
    if (c.len_mode() == 2) begin
      if (c.len_b() < c.len_a()) length = c.len_a();
      else length = c.len_a() + int'((longint'(u) * longint'(c.len_b() - c.len_a() + 1)) >>> 16);
    end
    if (c.len_mode() == 3) begin
      longint total = 0;
      foreach (mix_weight[i]) total += mix_weight[i];
      if (total == 0) length = c.len_a();
      else begin
        longint r = (longint'(u) * total) >>> 16;
        longint sum = 0;
        for (int i = 0; i < MIX_ENTRIES; i++) begin
          sum += mix_weight[i];
          if (r < sum) begin
            length = mix_len[i];
            break;
          end
        end
      end
    end
    return clamp_len(length);
  endfunction

  // TIME OF DAY AND SCHEDULE TIME
  // Schedule time of the first column, from cycle from_cycle on, whose time is at or after key
  function longint unsigned tod_column(bit [127:0] key, longint unsigned from_cycle);
    for (int i = tod.epoch_index(from_cycle); i < tod.epochs.size(); i++) begin
      longint unsigned origin = tod.epochs[i].cycle;
      longint unsigned first = (origin > from_cycle) ? origin : from_cycle;
      bit [127:0] value = tod.epochs[i].value;
      bit [127:0] inc = 128'(tod.epochs[i].inc);
      bit [127:0] quarter = 128'(tod.epochs[i].inc >> 2);
      longint unsigned n;
      int column;
      if (value + 128'(first - origin) * inc >= key) begin
        n = first;
        column = 0;
      end else begin
        longint unsigned after = origin + longint'((key - value + inc - 1) / inc);
        n = after - 1;
        column = 4;
        for (int k = 1; k < 4; k++) begin
          if (value + 128'(n - origin) * inc + 128'(k) * quarter >= key) begin
            column = k;
            break;
          end
        end
        if (column == 4) begin
          n = after;
          column = 0;
        end
      end
      if (i + 1 >= tod.epochs.size() || n < tod.epochs[i+1].cycle)
        return (n * WORD_BYTES + longint'(column * COLUMN_BYTES)) & STIME_MASK;
    end
    return 0;
  endfunction

  // Time of day of the column that starts at or after a schedule time
  function bit [127:0] stime_tod(longint unsigned stime);
    longint unsigned column = round_up8(stime);
    return tod.column_units(column / WORD_BYTES, int'((column % WORD_BYTES) / COLUMN_BYTES));
  endfunction

  // First key index at or after a time of day
  // ABS_SKIP_COUNT after a number of skipped indices, saturating at 2^32 - 1
  static function bit [31:0] skip_count(longint unsigned skipped);
    return (skipped >= 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(skipped);
  endfunction

  static function longint unsigned abs_index_at(tb_stream_cfg c, bit [127:0] time_units);
    bit [127:0] start = c.start_time();
    bit [127:0] period = c.abs_period();
    if (time_units <= start) return 0;
    return longint'((time_units - start + period - 1) / period);
  endfunction

  // Skips the key indices of a generator keyed before a time of day and returns their count.
  // A skip ends at the load's time of day plus 2,400 ns.
  static function longint unsigned abs_skip(tb_sched_gen g, bit [127:0] time_units);
    bit [127:0] period = g.cfg.abs_period();
    longint unsigned skipped;
    if (g.abs_next >= time_units) return 0;
    // a START at or after STOP counts nothing, later indices past STOP count like the others
    if (g.cfg.stop_at() && !g.abs_has_last && g.abs_next >= g.cfg.stop_time()) return 0;
    skipped = longint'((time_units - g.abs_next + period - 1) / period);
    g.abs_next = g.abs_next + 128'(skipped) * period;
    g.abs_last = g.abs_next - period;
    g.abs_has_last = 1;
    g.k += skipped;
    return skipped;
  endfunction

  // Load after a commit, SET or STEP at time of day t: a candidate earlier than t + 1,000 ns
  // starts a skip to t + 2,400 ns, a later one is kept. A stream with no key yet compares its
  // START with t + 2,400 ns, as at a start.
  static function longint unsigned abs_reload(tb_sched_gen g, bit [127:0] t);
    bit [127:0] margin = ns_units(g.abs_has_last ? ABS_RELOAD_SKIP_NS : ABS_START_SKIP_NS);
    if (g.abs_next >= t + margin) return 0;
    return abs_skip(g, t + ns_units(ABS_START_SKIP_NS));
  endfunction

  // PLANS
  // A new generator for a start; for mode 3 and START_AT the start time sets the first key
  function tb_sched_gen sched_start(int stream, longint unsigned first_key,
                                    longint unsigned now_cycle, longint unsigned first_index = 0);
    tb_sched_gen g = new();
    g.stream = stream;
    g.cfg = cfg[stream].copy();
    g.key = first_key;
    g.lfsr = g.cfg.len_seed();
    g.raw_len = g.cfg.len_a();
    g.first_seq = g.cfg.word[W_FIRST_SEQ];
    g.k = first_index;
    g.plan_cycle = now_cycle;
    g.absolute = g.cfg.mode() == 3;
    if (g.absolute) begin
      g.abs_next = g.cfg.start_time() + 128'(first_index) * g.cfg.abs_period();
      g.abs_has_last = first_index != 0;
      g.abs_last = g.abs_next - g.cfg.abs_period();
    end
    // the later of the start time's column and the key of an immediate start
    if (g.cfg.mode() != 3 && g.cfg.start_at()) begin
      longint unsigned column = tod_column(g.cfg.start_time(), g.plan_cycle);
      g.on_start_column = !stime_before(column, first_key);
      if (g.on_start_column) g.key = column;
    end
    return g;
  endfunction

  // The next frame of a generator, or null once its stop time is reached
  function tb_tx_desc sched_next(tb_sched_gen g);
    tb_stream_cfg c = g.cfg;
    tb_tx_desc d;
    bit [15:0] u;
    if (g.stopped) return null;
    if (c.word[W_REPEAT] != 0 && (c.mode() == 2 ? g.bursts >= int'(c.word[W_REPEAT]) :
                                  g.j >= c.word[W_REPEAT]))
      return null;
    d = new();
    d.stream = g.stream;
    d.index = g.j;
    d.seq = g.first_seq + 32'(g.j);
    d.cfg = c;
    d.plan_cycle = g.plan_cycle;
    g.lfsr = len_advance(g.lfsr);
    u = g.lfsr[15:0];
    if (g.j > 0) g.raw_len = next_stepped(c, g.raw_len);
    d.len = draw_len(c, u, g.raw_len);
    if (g.absolute) begin
      d.gated = 1;
      d.tod_key = g.abs_next;
      d.key = tod_column(d.tod_key, g.plan_cycle);
      if (c.stop_at() && d.tod_key >= c.stop_time()) g.stopped = 1;
      g.abs_last = g.abs_next;
      g.abs_has_last = 1;
      g.abs_next = g.abs_next + c.abs_period();
      g.k++;
    end else begin
      d.key = g.key & STIME_MASK;
      if (g.j == 0 && c.start_at() && g.on_start_column) begin
        d.tod_check = 1;
        d.tod_key = c.start_time();
      end
      if (c.stop_at() && stime_tod(d.key) >= c.stop_time()) g.stopped = 1;
      g.last_key = g.key;
      g.last_len = d.len;
      g.key = g.key + spacing(c, g, d.len);
      if (c.mode() == 2) begin
        if (g.position + 1 >= c.burst_len()) begin
          g.position = 0;
          g.bursts++;
        end else g.position++;
      end
    end
    if (g.stopped) return null;
    g.j++;
    return d;
  endfunction

  // Stepped value of the next frame, kept in every length mode with that frame's fields
  static function int next_stepped(tb_stream_cfg c, int stepped);
    int next = stepped + c.len_step();
    if (c.len_mode() == 1 && next >= c.len_a() && next <= c.len_b()) return next;
    return c.len_a();
  endfunction

  // Frames 0 to count-1 of a generator taken as released without planning them: the sequence,
  // the length generator and the stepped value move on
  static function void sched_skip_frames(tb_sched_gen g, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      g.lfsr = len_advance(g.lfsr);
      if (g.j > 0) g.raw_len = next_stepped(g.cfg, g.raw_len);
      g.j++;
    end
  endfunction

  // Distance to the next key of a schedule-time stream after a frame of the given length
  static function longint unsigned spacing(tb_stream_cfg c, tb_sched_gen g, int length);
    if (c.mode() == 1) begin
      longint unsigned step = c.period();
      if (c.word[W_PERIOD_DEN] != 0) begin
        g.acc = g.acc + c.word[W_PERIOD_REM];
        if (g.acc >= c.word[W_PERIOD_DEN]) begin
          g.acc = g.acc - c.word[W_PERIOD_DEN];
          step++;
        end
      end
      return step;
    end
    if (c.mode() == 2 && g.position + 1 >= c.burst_len())
      return 8 + longint'(length) + c.burst_gap();
    return 8 + longint'(length) + c.gap();
  endfunction

  // Up to count frames of a generator into a plan
  function int sched_plan(tb_sched_gen g, int count, ref tb_tx_desc plan[$]);
    int made = 0;
    for (int i = 0; i < count; i++) begin
      tb_tx_desc d = sched_next(g);
      if (d == null) break;
      plan.push_back(d);
      made++;
    end
    return made;
  endfunction

  // A commit between the last released frame and the next: the next key follows the last
  // released one at the new spacing, lengths and the generator continue. Whether that frame
  // ended its burst was decided when it was generated: the committed position is then 0.
  function void sched_recommit(tb_sched_gen g, tb_stream_cfg c);
    g.cfg = c.copy();
    g.acc = 0;
    if (g.j == 0) begin
      g.first_seq = c.word[W_FIRST_SEQ];
      g.lfsr = c.len_seed();
      g.raw_len = c.len_a();
    end
    if (g.absolute) begin
      g.abs_next = g.abs_has_last ? g.abs_last + c.abs_period() : c.start_time();
      return;
    end
    if (c.mode() == 2)
      g.key = g.last_key + 8 + longint'(g.last_len) + ((g.position == 0) ? c.burst_gap() : c.gap());
    else g.key = g.last_key + spacing(g.cfg, g, g.last_len);
  endfunction
