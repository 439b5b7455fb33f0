  // RELOADS BESIDE ANOTHER STREAM
  // Streams 1 to 255 run on absolute keys. The keys of one period are packed into its first
  // 3.2 us, 16 to each 200 ns window and clear of the window's first column, where stream 0
  // keys a frame every 200 ns (seeds 1 and 3). Seed 2 (+LINE_RATE) runs stream 0 at line rate
  // for 15 us around each event instead, away from the packed keys. A STEP of +32 s makes every
  // stream skip 625,000 indices (20 bits), and a commit then halves the period. Seed 3 steps
  // by 2^30 s (about 2 x 10^13 indices, 45 bits), so that the searches may take longer than
  // the lookahead. Stream 0 must start at its own column throughout, whatever the reloads do.
  //
  // With 255 streams a period of 1 us would overbook the port 1.7 times, so the periods are
  // 51.2 us and 25.6 us. The events sit 9 us into a period, where no key lies within the
  // skip limits of the load (T(c) + 2,400 ns with c up to B cycles after the event) or at the
  // release limit of the commit, so the model knows each stream's next key exactly.
  localparam int RELOAD_STREAMS = 255;
  localparam longint unsigned RELOAD_PERIOD_NS = 51_200;
  localparam longint unsigned RELOAD_PHASE_NS = 9_000;  // event within its period
  localparam longint unsigned RELOAD_WINDOW_NS = 12_000;  // stream 0 checked after an event
  localparam longint unsigned RELOAD_SPACING = 2500;  // stream 0 on seed 1, 200 ns
  localparam int RELOAD_BURST = 2240;  // stream 0 frames at line rate, about 15 us

  tb_sched_gen reload_gen[NUM_TX_STREAMS];
  tb_sched_rec reload_rec;
  longint unsigned reload_key[bit [31:0]];  // key of each planned frame of stream 0
  int reload_late;

  // Offset of a stream's key from the start of its period
  static function bit [127:0] reload_offset(int s);
    int slot = s - 1;
    return ns_units(200 * longint'(slot / 16) + 16 + 11 * longint'(slot % 16));
  endfunction

  // Absolute-time frames keyed before a time of day
  function void reload_plan(bit [127:0] limit, ref tb_tx_desc plan[$]);
    for (int s = 1; s <= RELOAD_STREAMS; s++) begin
      reload_gen[s].plan_cycle = vif.cyc;
      while (reload_gen[s].abs_next < limit) begin
        tb_tx_desc d = env.model.sched_next(reload_gen[s]);
        if (d == null) break;
        plan.push_back(d);
      end
    end
  endfunction

  // Frames of stream 0 from a key, with their keys kept for the direct check
  function void reload_stream0(longint unsigned key, int count, ref tb_tx_desc plan[$]);
    tb_tx_desc part[$];
    plan_frames(0, key, count, part);
    foreach (part[i]) begin
      reload_key[part[i].seq] = part[i].key;
      plan.push_back(part[i]);
    end
  endfunction

  task reload_wait_tod(bit [127:0] t);
    while (tod_now() < t) env.wait_cycles(10);
  endtask

  // Every recorded frame of stream 0 at its model column; those in the window after an event
  // are counted apart
  function void reload_check_stream0(string what, longint unsigned event_cycle);
    longint unsigned window_end = event_cycle + RELOAD_WINDOW_NS * 390625 / 1_000_000;
    int in_window = 0;
    int late = 0;
    longint unsigned worst = 0;
    foreach (reload_rec.sent[i]) begin
      tb_sched_rec::sent_t f = reload_rec.sent[i];
      longint unsigned column;
      if (f.stream != 0) continue;
      if (!reload_key.exists(f.seq)) begin
        tb_report::error($sformatf("[reload] %s: stream 0 sends seq 0x%08x, not planned", what,
                                   f.seq));
        continue;
      end
      column = round_up8(reload_key[f.seq]);
      if (f.cycle >= event_cycle && f.cycle < window_end) in_window++;
      if (f.start != column) begin
        longint unsigned off = (f.start - column) & STIME_MASK;
        late++;
        if (!stime_before(f.start, column) && off > worst) worst = off;
        if (reload_late++ < 12)
          tb_report::error($sformatf(
                           "[reload] %s: stream 0 seq 0x%08x keyed %0d starts at %0d (%0s %0d bytes, cycle %0d, %0d cycles after the event)",
                           what, f.seq, reload_key[f.seq], f.start,
                           stime_before(f.start, column) ? "early by" : "late by",
                           stime_before(f.start, column) ? (column - f.start) & STIME_MASK : off,
                           f.cycle, longint'(f.cycle) - longint'(event_cycle)));
      end
    end
    $display(
        "[reload] %s: %0d frames of stream 0 recorded, %0d in the %0d ns after the event, %0d off their column, latest by %0d bytes",
        what, reload_rec.sent.size(), in_window, RELOAD_WINDOW_NS, late, worst);
  endfunction

  // Skip counts of every absolute-time stream against the model
  task reload_check_counts(string what);
    int wrong = 0;
    for (int s = 1; s <= RELOAD_STREAMS; s++) begin
      bit [31:0] value;
      env.regs.write(REG_ABS_SKIP_SELECT, s);
      env.regs.read(REG_ABS_SKIP_COUNT, value);
      if (value != env.model.abs_skips[s] && wrong++ < 5)
        tb_report::error($sformatf("[reload] %s: ABS_SKIP_COUNT of stream %0d reads %0d, model %0d",
                                   what, s, value, env.model.abs_skips[s]));
    end
    $display("[reload] %s: %0d skip counts differ from the model", what, wrong);
  endtask

  // Load of every stream at the first and the last cycle that the specification allows: both
  // must give the same next key
  function void reload_loads(string what, longint unsigned first, longint unsigned last);
    for (int s = 1; s <= RELOAD_STREAMS; s++) begin
      tb_sched_gen late_load = new();
      longint unsigned skipped;
      late_load.cfg = reload_gen[s].cfg;
      late_load.abs_next = reload_gen[s].abs_next;
      late_load.abs_last = reload_gen[s].abs_last;
      late_load.abs_has_last = reload_gen[s].abs_has_last;
      skipped = tb_model::abs_reload(reload_gen[s], env.tod.at(first));
      void'(tb_model::abs_reload(late_load, env.tod.at(last)));
      tb_report::check(late_load.abs_next == reload_gen[s].abs_next, $sformatf(
                       "[reload] test setup: stream %0d loads differently at cycles %0d and %0d",
                       s, first, last));
      env.model.abs_skips[s] = tb_model::skip_count(longint'(env.model.abs_skips[s]) + skipped);
    end
    $display("[reload] %s: stream 1 skips to key index %0d, skip count %0d", what,
             reload_gen[1].k, env.model.abs_skips[1]);
  endfunction

  // Stream 0 at line rate from 2 us before an event to 13 us after it (seed 2)
  task reload_burst(bit [127:0] event_tod, ref tb_tx_desc plan[$]);
    longint unsigned key;
    reload_wait_tod(event_tod - ns_units(5_000));
    key = round_up8(env.now_stime() + longint'((event_tod - ns_units(2_000) - tod_now()) >> 32) *
                    25 / 2);
    tb_report::check(env.now_stime() + START_LEAD_BYTES + 2048 < key,
                     "[reload] test setup: stream 0 started too late for its key");
    reload_key.delete();
    reload_rec.sent = {};
    reload_stream0(key, RELOAD_BURST, plan);
    expect_more(plan);
    plan = {};
    env.start_stream(0, key);
  endtask

  task test_sched_reload_other();
    tb_tx_desc plan[$];
    tb_stream_cfg shorter[NUM_TX_STREAMS];
    bit line_rate = $test$plusargs("LINE_RATE");
    bit [127:0] period = ns_units(RELOAD_PERIOD_NS);
    bit [127:0] half = ns_units(RELOAD_PERIOD_NS / 2);
    bit [127:0] base;
    bit [127:0] event_tod;
    longint unsigned key;
    longint unsigned base_stime;
    longint unsigned response;
    longint unsigned applied;
    longint unsigned first;
    longint unsigned step_sec;
    longint unsigned bound_step;
    longint unsigned bound_commit = resolve_bound(0);
    if (!$value$plusargs("STEP_SEC=%d", step_sec)) step_sec = 32;
    bound_step = resolve_bound(step_sec * NS_PER_SEC / RELOAD_PERIOD_NS);
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 3_000);
    env.regs.write(REG_TOD_SET_NS, 250_000_000);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 3_000, 250_000_000);
    settle_tod();

    // streams
    env.bus.random_timing = 0;
    env.program_stream(0, fixed_gap_cfg(64, line_rate ? 12 : int'(RELOAD_SPACING) - 72,
                                        line_rate ? RELOAD_BURST : 0, 32'h0C00_0000, 2));
    for (int s = 1; s <= RELOAD_STREAMS; s++) begin
      tb_stream_cfg c = new();
      c.set_absolute(64, 0, period);
      c.word[W_FIRST_SEQ] = 32'(s << 20);
      c.set_builder(1, 1, 0, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 1));
      env.program_stream(s, c);
    end
    commit_sched();

    // the first period starts at the column of a frame of stream 0, 20 us after its first key
    key = env.safe_start_key(12_000) & ~longint'(WORD_BYTES - 1);
    base_stime = key + RELOAD_SPACING * 100;
    base = env.model.stime_tod(base_stime);
    for (int s = 1; s <= RELOAD_STREAMS; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      c.set_start_time(base + reload_offset(s));
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
        env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
    end
    commit_sched();
    reload_rec = new(env.model, env.model.cfg[0]);
    env.tx_mon.sinks.push_back(reload_rec);
    env.regs.set_start_key(0);
    for (int s = 1; s <= RELOAD_STREAMS; s++) begin
      reload_gen[s] = env.model.sched_start(s, 0, vif.cyc);
      env.regs.stream_cmd(s, STREAM_OP_START);
    end
    env.bus.random_timing = 1;
    reload_plan(base + period, plan);
    if (!line_rate) begin
      tb_report::check(env.now_stime() + START_LEAD_BYTES + 2048 < key,
                       "[reload] test setup: stream 0 started too late for its key");
      reload_stream0(key, 1000, plan);
      env.start_stream(0, key);
    end
    expect_more(plan);
    plan = {};

    // STEP of +32 s
    event_tod = base + ns_units(RELOAD_PHASE_NS);
    if (line_rate) reload_burst(event_tod, plan);
    reload_wait_tod(event_tod);
    env.regs.write(REG_TOD_STEP_SEC, 32'(step_sec));
    env.regs.write(REG_TOD_STEP_NS, 0);
    env.regs.write(REG_TOD_CMD, TOD_CMD_STEP);
    response = env.bus.last_write_resp_cycle;
    env.tod.pend(tb_tod_model::CMD_STEP, env.bus.last_write_addr_cycle,
                 response + TOD_WAIT_CYCLES, longint'(step_sec), 0);
    wait_tod_placed();
    applied = env.tod.epochs[$].cycle;
    $display("[reload] STEP +%0d s applied in cycle %0d, %0d cycles after its response", step_sec,
             applied, longint'(applied) - longint'(response));
    reload_loads("STEP", applied, applied + bound_step);
    base = base + ns_units(step_sec * NS_PER_SEC) + period;
    reload_plan(base + period, plan);
    expect_more(plan);
    plan = {};
    env.wait_cycles(int'(RELOAD_WINDOW_NS * 390625 / 1_000_000) + 500);
    reload_check_stream0("STEP", applied);
    reload_rec.sent = {};
    reload_check_counts("STEP");

    // the shorter period in the shadow, then a commit 9 us into the next period
    for (int s = 1; s <= RELOAD_STREAMS; s++) begin
      shorter[s] = env.model.cfg[s].copy();
      shorter[s].sched_ext[X_ABS_PERIOD_NS] = 32'(RELOAD_PERIOD_NS / 2);
      env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * X_ABS_PERIOD_NS),
                     shorter[s].sched_ext[X_ABS_PERIOD_NS]);
    end
    event_tod = base + ns_units(RELOAD_PHASE_NS);
    if (line_rate) reload_burst(event_tod, plan);
    reload_wait_tod(event_tod);
    tb_report::check(reload_gen[RELOAD_STREAMS].abs_next > event_tod,
                     "[reload] test setup: keys of the period still to plan at the commit");
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
    first = env.bus.last_write_addr_cycle;
    response = env.bus.last_write_resp_cycle;
    for (int s = 1; s <= RELOAD_STREAMS; s++) begin
      env.model.cfg[s] = shorter[s];
      env.model.sched_recommit(reload_gen[s], shorter[s]);
    end
    reload_loads("commit", first, response + 16 + bound_commit);
    reload_plan(base + ns_units(RELOAD_PERIOD_NS) + half, plan);
    expect_more(plan);
    plan = {};
    env.regs.wait_commit_idle();
    env.wait_cycles(int'(RELOAD_WINDOW_NS * 390625 / 1_000_000) + 500);
    reload_check_stream0("commit", first);

    // the packed keys of the next two periods at their columns, then every stream stopped
    reload_wait_tod(reload_gen[RELOAD_STREAMS].abs_last + ns_units(2_000));
    foreach (env.tx_sb.expected[i])
    if (env.tx_sb.expected[i].stream != 0)
      tb_report::error($sformatf("[reload] stream %0d seq 0x%08x never started",
                                 env.tx_sb.expected[i].stream, env.tx_sb.expected[i].seq));
    reload_check_counts("commit");
    env.regs.stream_cmd(0, STREAM_OP_STOP, 1);
    for (int s = 0; s <= RELOAD_STREAMS; s++) env.tx_sb.stop_stream(s);
    env.wait_cycles(3000);
    for (int s = 0; s <= RELOAD_STREAMS; s++) env.tx_sb.trim_stream(s);
    env.regs.check_read(REG_STREAM_RUNNING, 0, '1, "STREAM_RUNNING after the stop of every stream");
    print_sched_summary();
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask

  // START AND COMMIT OF ONE STREAM AROUND THE BANK COPY
  // A start and a STREAM_COMMIT written back to back, with ENABLE flipped by the commit, while
  // stream 0 is being released. The trials step the raced stream through the table, so that
  // the copy of its row into the new shadow falls at a different time after the commit, queue
  // 0 to 7 stops ahead of the start (the first of them to every stream in every other round),
  // and move the pair over stream 0's releases cycle by cycle.
  //   0: idle stream, ENABLE 1 to 0: it starts at START_KEY with the new configuration
  //   1: idle stream, ENABLE 0 to 1: the start is ignored and the stream stays idle
  //   2: running stream, ENABLE 1 to 0: it restarts at START_KEY with the new configuration
  task test_sched_cmd_bank_race();
    localparam int RUNNER = 0;
    int raced[12] = '{1, 2, 3, 7, 20, 33, 64, 99, 129, 200, 250, 255};
    int trials;
    int wrong = 0;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 48;
    env.loop_on = 0;
    setup_traffic();
    for (int trial = 0; trial < trials; trial++) begin
      tb_tx_desc plan[$];
      int kind = trial % 3;
      int stream = raced[(trial / 3) % 12];
      int fillers = (trial / 3 + trial / 36) % 8;
      bit all_first = fillers > 0 && (trial / 6) % 2 == 1;
      bit old_enable = kind != 1;
      bit starts = kind != 1;
      tb_stream_cfg fresh;
      longint unsigned runner_key;
      longint unsigned race_key;
      longint unsigned response;
      bit [31:0] running;
      int waited;

      // the old bank, and stream 0 and the running kind started on it
      env.program_stream(RUNNER, fixed_gap_cfg(64, 40, 400, 32'h0F00_0000, 1));
      env.program_stream(stream, race_cfg(64, 1000, 32'h0100_0000 + 32'(trial << 12), old_enable));
      commit_sched();
      if (kind == 2) begin
        longint unsigned key = env.safe_start_key();
        plan_frames(stream, key, 300, plan);
        env.start_stream(stream, key);
      end
      runner_key = env.safe_start_key();
      plan_frames(RUNNER, runner_key, 400, plan);
      expect_more(plan);
      plan = {};
      env.start_stream(RUNNER, runner_key);

      // the new bank in the shadow
      fresh = race_cfg(96 + 8 * (trial % 4), 800, 32'h0200_0000 + 32'(trial << 12), !old_enable);
      fresh.word[W_REPEAT] = 12;
      env.program_stream(stream, fresh);

      // the pair, 60 to 66 cycles into stream 0's releases
      while (env.now_stime() + LOOKAHEAD_BYTES < runner_key + 32 * (60 + trial % 7))
        env.wait_cycles(1);
      race_key = env.safe_start_key(700);
      env.regs.set_start_key(race_key);
      env.bus.random_timing = 0;
      race_fillers(fillers, all_first);
      race_cmd(stream, STREAM_OP_START);
      race_commit(response);
      env.bus.random_timing = 1;

      // expected frames
      if (all_first) env.tx_sb.stop_stream(RUNNER);
      env.tx_sb.stop_stream(stream);
      if (starts) begin
        plan_frames(stream, race_key, 12, plan);
        expect_more(plan);
        plan = {};
      end
      env.wait_cycles(600);
      env.regs.read(REG_STREAM_RUNNING + 20'(4 * (stream / 32)), running);
      if (running[stream%32] != starts && wrong++ < 10)
        tb_report::error($sformatf(
                         "[sched] trial %0d kind %0d stream %0d fillers %0d%s: STREAM_RUNNING %0d after the race",
                         trial, kind, stream, fillers, all_first ? " (all)" : "", running[stream%32]));
      $display("[sched] trial %0d kind %0d stream %0d fillers %0d%s: commit response in cycle %0d",
               trial, kind, stream, fillers, all_first ? " (all)" : "", response);

      // the restarted stream's twelve frames, then both streams stopped
      waited = 0;
      while (waited < 20_000) begin
        int left = 0;
        foreach (env.tx_sb.expected[i]) if (!env.tx_sb.expected[i].droppable) left++;
        if (left == 0) break;
        env.wait_cycles(50);
        waited += 50;
      end
      foreach (env.tx_sb.expected[i])
      if (!env.tx_sb.expected[i].droppable && wrong++ < 10)
        tb_report::error($sformatf("[sched] trial %0d: stream %0d seq 0x%08x never started", trial,
                                   env.tx_sb.expected[i].stream, env.tx_sb.expected[i].seq));
      env.regs.stream_cmd(stream, STREAM_OP_STOP);
      env.regs.stream_cmd(RUNNER, STREAM_OP_STOP);
      env.wait_cycles(1000);
      env.tx_sb.trim_stream(stream);
      env.tx_sb.trim_stream(RUNNER);
    end
    print_sched_summary();
    env.regs.check_read(REG_STREAM_RUNNING, 0, '1, "STREAM_RUNNING after the trials");
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask

  // LINE RATE WITH COLLIDING RELEASES
  // Fixed-gap streams of 64-byte frames, each keyed every 84 N bytes for N streams, fill the
  // port at the 12-byte gap. Their first keys lie off the 84-byte frame grid by a random number
  // of bytes, so keys of different streams fall close together and the port rule carries
  // frames behind their keys. Two streams start in mid-traffic, and a commit that changes only
  // an idle stream regenerates every running stream while frames are released. Every start is
  // the model's, and while all streams run the idle bytes average 12 per gap within the DIC.
  task test_line_rate_pick();
    int n_streams;
    int per_stream;
    int total = 0;
    int stream_ids[8] = '{3, 77, 12, 250, 140, 1, 201, 66};
    longint unsigned period;
    longint unsigned base;
    longint unsigned keys[8];
    longint unsigned full_from;
    longint unsigned full_to;
    longint unsigned idle_from;
    longint unsigned idle_to;
    int frames_from;
    int frames_to;
    tb_stream_cfg idle_cfg;
    if (!$value$plusargs("STREAMS=%d", n_streams)) n_streams = 6;
    if (!$value$plusargs("FRAMES=%d", per_stream)) per_stream = 2500;
    period = 84 * longint'(n_streams);
    env.loop_on = 0;
    setup_traffic();
    env.set_port_ipg(12);
    for (int i = 0; i < n_streams; i++)
      env.program_stream(stream_ids[i], fixed_gap_cfg(
                         64, int'(period) - 72, per_stream, 32'(i << 24), i % 4));
    commit_sched();

    // first keys off the frame grid, the last two streams 400 periods later
    base = env.safe_start_key(1500) & ~longint'(WORD_BYTES - 1);
    for (int i = 0; i < n_streams; i++) begin
      keys[i] = base + 84 * longint'(i) + longint'($urandom_range(1, 83));
      if (i >= n_streams - 2) keys[i] += 400 * period;
      $display("[line_rate] stream %0d: first key %0d, %0d bytes off the frame grid",
               stream_ids[i], keys[i], (keys[i] - base) % 84);
    end
    for (int i = 0; i < n_streams; i++) begin
      tb_tx_desc plan[$];
      plan_frames(stream_ids[i], keys[i], per_stream, plan);
      expect_more(plan);
      total += per_stream;
    end
    for (int i = n_streams - 3; i >= 0; i--) env.start_stream(stream_ids[i], keys[i]);

    // the late starts, then a commit in the middle of the traffic
    while (env.now_stime() + START_LEAD_BYTES + 8192 < keys[n_streams - 1]) env.wait_cycles(10);
    for (int i = n_streams - 1; i >= n_streams - 2; i--) begin
      tb_report::check(env.now_stime() + START_LEAD_BYTES < keys[i],
                       "[line_rate] test setup: late start written after its key");
      env.start_stream(stream_ids[i], keys[i]);
    end
    // at exactly line rate the port can take hundreds of periods to fall behind every key
    full_from = keys[n_streams - 1] + 800 * period;
    full_to = keys[0] + longint'(per_stream - 20) * period;
    while (env.now_stime() < full_from) env.wait_cycles(1);
    idle_from = env.tx_sb.idle_bytes;
    frames_from = env.tx_sb.matched;
    env.wait_cycles(int'(40 * period / WORD_BYTES) + $urandom_range(0, 20));
    idle_cfg = fixed_gap_cfg(128, 1000, 10, 32'h00AB_0000, 3);
    idle_cfg.word[W_GEN_CTRL][8] = 0;
    env.program_stream(160, idle_cfg);
    commit_sched();
    while (env.now_stime() < full_to) env.wait_cycles(1);
    idle_to = env.tx_sb.idle_bytes;
    frames_to = env.tx_sb.matched;

    env.drain(total * 84 / 16 + 20000);
    env.print_tx_summary();
    tb_report::check(env.tx_sb.matched == total, $sformatf(
                     "%0d frames sent, model %0d", env.tx_sb.matched, total));
    tb_report::check(env.tx_sb.dic_max <= 7, "deficit idle count above 7");
    $display("[line_rate] %0d streams at line rate: %0d idle bytes over %0d gaps", n_streams,
             idle_to - idle_from, frames_to - frames_from);
    tb_report::check(
        idle_to - idle_from >= 12 * longint'(frames_to - frames_from) - 7 &&
                     idle_to - idle_from <= 12 * longint'(frames_to - frames_from) + 7,
        "long-run gap at line rate differs from PORT_IPG by more than the DIC bound");
    env.wait_cycles(100);
    tb_report::check(env.tx_mon.frames == total, "frames after the last expected one");
    env.check_port_counters();
  endtask
