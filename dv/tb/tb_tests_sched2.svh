  // LINE RATE WITH STREAMS OFF THEIR FRAME GRIDS
  // Fixed-gap streams of 64-byte frames share the port at line rate: stream i keys frame j at
  // the column at or before 84 (i + N j), so every stream sits on its own column phase and the
  // merged keys never wait behind the port rule. Frames, starts and idle bytes are the model's.
  task test_line_rate_mix();
    int frames;
    int n_streams;
    int per_stream;
    longint unsigned base;
    longint unsigned span;
    longint unsigned keys[$];
    int streams[$];
    int counts[$];
    int stream_ids[8] = '{0, 37, 1, 200, 64, 5, 255, 128};
    real rate;
    real gap;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 40000;
    if (!$value$plusargs("STREAMS=%d", n_streams)) n_streams = 4;
    per_stream = frames / n_streams;
    frames = per_stream * n_streams;
    env.loop_on = 0;
    setup_traffic();
    env.set_port_ipg(12);
    for (int i = 0; i < n_streams; i++)
      env.program_stream(stream_ids[i], fixed_gap_cfg(
                         64, 84 * n_streams - 72, per_stream, 32'(i << 24), i % 4));
    commit_sched();
    base = env.safe_start_key(1500) & ~longint'(WORD_BYTES - 1);
    for (int i = 0; i < n_streams; i++) begin
      streams.push_back(stream_ids[i]);
      keys.push_back(base + longint'(84 * i) & ~longint'(COLUMN_BYTES - 1));
      counts.push_back(per_stream);
      $display("[line_rate] stream %0d: first key %0d, column phase %0d", stream_ids[i], keys[i],
               (keys[i] % WORD_BYTES) / COLUMN_BYTES);
    end
    expect_streams(streams, keys, counts);
    // starts written last to first, so that every command acts before the first key
    for (int i = n_streams - 1; i >= 0; i--) env.start_stream(streams[i], keys[i]);
    env.drain(frames * 84 / 16 + 20000);
    env.print_tx_summary();
    tb_report::check(env.tx_sb.matched == frames, $sformatf(
                     "%0d frames sent, model %0d", env.tx_sb.matched, frames));
    tb_report::check(env.tx_sb.dic_max <= 7, "deficit idle count above 7");
    span = env.tx_sb.port_end - env.tx_mon.first_start;
    gap  = real'(env.tx_sb.idle_bytes) / real'(frames - 1);
    rate = real'(frames) / (real'(span + 12) * 0.08e-9);
    $display("[line_rate] %0d streams: idle bytes %0d over %0d gaps, average gap %0.6f bytes",
             n_streams, env.tx_sb.idle_bytes, frames - 1, gap);
    $display("[line_rate] measured %0.1f frames/s, line rate 148809523.8 frames/s", rate);
    tb_report::check(
        env.tx_sb.idle_bytes >= 64'd12 * longint'(frames - 1) - 7 &&
                     env.tx_sb.idle_bytes <= 64'd12 * longint'(frames - 1) + 7,
        "long-run gap differs from PORT_IPG by more than the DIC bound");
    env.wait_cycles(100);
    tb_report::check(env.tx_mon.frames == frames, "frames after the last expected one");
    env.check_port_counters();
  endtask

  // STREAM COMMANDS AND A COMMIT BACK TO BACK
  // Commands written with no idle cycle between them, behind up to five stops of idle streams
  task race_write(bit [19:0] addr, bit [31:0] data);
    env.regs.write(addr, data, RESP_OKAY, 1);
  endtask

  task race_fillers(int count, bit all_first);
    for (int i = 0; i < count; i++)
      race_write(REG_STREAM_CMD, {15'd0, all_first && i == 0, 6'd0, 2'(STREAM_OP_STOP), 8'(100 + i)
                 });
  endtask

  task race_cmd(int stream, int op);
    race_write(REG_STREAM_CMD, {22'd0, 2'(op), 8'(stream)});
  endtask

  task race_commit(output longint unsigned response);
    race_write(REG_CMD, CMD_STREAM_COMMIT);
    response = env.bus.last_write_resp_cycle;
    env.model.mix_len = mix_shadow_len;
    env.model.mix_weight = mix_shadow_weight;
  endtask

  function tb_stream_cfg race_cfg(int length, int gap, bit [31:0] first_seq, bit enable);
    tb_stream_cfg c = fixed_gap_cfg(length, gap, 0, first_seq, 1);
    c.word[W_GEN_CTRL][8] = enable;
    return c;
  endfunction

  // STREAM COMMANDS AND COMMITS IN WRITE ORDER, AT THE RACE
  // Each trial writes a start and a STREAM_COMMIT back to back while stream 9 is running and
  // being released, with ENABLE flipped by the commit:
  //   0: START(9), COMMIT      the start reads the old bank and the commit applies to it
  //   1: COMMIT, START(9)      the start reads the new bank
  //   2: START(20), COMMIT, START(21), with stream 9 running through the commit
  //   3: STOP(9), START(9), COMMIT
  // Up to five stops of idle streams are queued ahead, in every other group of trials led by a
  // stop of every stream, so that the start can still wait in the command queue when the
  // commit acts.
  task test_sched_cmd_race();
    localparam int RUNNER = 9;
    localparam int FIRST = 20;
    localparam int SECOND = 21;
    tb_stream_cfg base_cfg;
    tb_stream_cfg c;
    int trials;
    bit enable_pair = 1;
    bit pair_active = 1;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 24;
    env.loop_on = 0;
    setup_traffic();
    base_cfg = race_cfg(64, 300, 32'h0100_0000, 1);
    env.program_stream(FIRST, race_cfg(128, 700, 32'h0200_0000, enable_pair));
    env.program_stream(SECOND, race_cfg(96, 900, 32'h0300_0000, enable_pair));
    for (int trial = 0; trial < trials; trial++) begin
      tb_tx_desc plan[$];
      tb_tx_desc fresh[$];
      tb_sched_gen g;
      int kind = trial % 4;
      int fillers = (trial / 4) % 6;
      bit all_first = fillers > 0 && (trial / 4) % 2 == 1;
      int runner;
      longint unsigned key;
      longint unsigned race_key;
      longint unsigned placeholder;
      longint unsigned response;
      longint unsigned acted;
      bit [31:0] running;

      // stream 9 running on the old bank, and ENABLE of streams 20 and 21 as the trial needs
      enable_pair = (trial / 8) % 2 == 0;
      if (kind == 2 && enable_pair != pair_active) begin
        env.program_stream(FIRST, race_cfg(128, 700, 32'h0200_0000, enable_pair));
        env.program_stream(SECOND, race_cfg(96, 900, 32'h0300_0000, enable_pair));
        pair_active = enable_pair;
      end
      env.program_stream(RUNNER, base_cfg);
      commit_sched();
      key = env.safe_start_key();
      plan_frames(RUNNER, key, 400, plan);
      expect_more(plan);
      env.start_stream(RUNNER, key);
      env.wait_cycles(200 + (trial * 53) % 197);
      if (kind == 1) begin
        // ENABLE cleared by a commit that changes nothing else
        c = base_cfg.copy();
        c.word[W_GEN_CTRL][8] = 0;
        env.program_stream(RUNNER, c);
        commit_sched();
      end

      // shadow bank for the race
      case (kind)
        0, 3:
        env.program_stream(RUNNER, race_cfg(
                           64 + 40 * (trial % 5), 260 + 8 * trial, 32'(trial << 20), 0));
        1: env.program_stream(RUNNER, base_cfg);
        default: begin
          env.program_stream(FIRST, race_cfg(128, 700, 32'h0200_0000 + 32'(trial), !enable_pair));
          env.program_stream(SECOND, race_cfg(96, 900, 32'h0300_0000 + 32'(trial), !enable_pair));
        end
      endcase
      race_key = env.safe_start_key(700);
      env.regs.set_start_key((kind == 2) ? race_key : 0);

      // the race
      env.bus.random_timing = 0;
      placeholder = env.now_stime() + START_LEAD_BYTES;
      race_fillers(fillers, all_first);
      case (kind)
        0: begin
          race_cmd(RUNNER, STREAM_OP_START);
          race_commit(response);
        end
        1: begin
          race_commit(response);
          race_cmd(RUNNER, STREAM_OP_START);
        end
        2: begin
          race_cmd(FIRST, STREAM_OP_START);
          race_commit(response);
          race_cmd(SECOND, STREAM_OP_START);
        end
        default: begin
          race_cmd(RUNNER, STREAM_OP_STOP);
          race_cmd(RUNNER, STREAM_OP_START);
          race_commit(response);
        end
      endcase
      env.bus.random_timing = 1;

      // expected frames: a restart of stream 9 at the command time plus the lead, or one of
      // streams 20 and 21 at START_KEY
      runner = (kind != 2) ? RUNNER : (enable_pair ? FIRST : SECOND);
      if (all_first) env.tx_sb.stop_stream(RUNNER);
      if (kind != 2) begin
        env.tx_sb.stop_stream(RUNNER);
        g = env.model.sched_start(RUNNER, placeholder, vif.cyc);
        void'(env.model.sched_plan(g, 200, fresh));
        foreach (fresh[i]) fresh[i].floating = 1;
        env.tx_sb.float_delta = '1;
      end else begin
        g = env.model.sched_start(runner, race_key, vif.cyc);
        void'(env.model.sched_plan(g, 200, fresh));
      end
      expect_more(fresh);
      // a stop of every stream ahead in the queue keeps the start waiting for a while
      env.wait_cycles(600);
      env.regs.read(REG_STREAM_RUNNING, running);
      tb_report::check(
          running[RUNNER] == (kind != 2 || !all_first) &&
                       running[FIRST] == (kind == 2 && enable_pair) &&
                       running[SECOND] == (kind == 2 && !enable_pair),
          $sformatf(
          "[sched] trial %0d kind %0d: STREAM_RUNNING 0x%08x after the race", trial, kind, running
          ));
      env.wait_cycles(START_LEAD_BYTES / WORD_BYTES + 600);
      if (kind != 2) begin
        if (env.tx_sb.float_delta == '1) begin
          tb_report::error($sformatf(
                           "[sched] trial %0d: the restart of stream 9 sent no frame", trial));
        end else begin
          acted = (placeholder - START_LEAD_BYTES + env.tx_sb.float_delta) / WORD_BYTES;
          $display(
              "[sched] trial %0d kind %0d fillers %0d%s: commit response in cycle %0d, start keyed from cycle %0d",
              trial, kind, fillers, all_first ? " (all)" : "", response, acted);
        end
      end else begin
        $display(
            "[sched] trial %0d kind 2 fillers %0d%s: stream %0d started, commit response in cycle %0d",
            trial, fillers, all_first ? " (all)" : "", runner, response);
        pair_active = !enable_pair;
      end

      // both streams stopped before the next trial
      env.regs.stream_cmd(RUNNER, STREAM_OP_STOP);
      env.regs.stream_cmd(runner, STREAM_OP_STOP);
      env.tx_sb.stop_stream(RUNNER);
      env.tx_sb.stop_stream(runner);
      env.wait_cycles(1500);
      env.tx_sb.trim_stream(RUNNER);
      env.tx_sb.trim_stream(runner);
      tb_report::check(
          env.tx_sb.expected.size() == 0, $sformatf(
          "[sched] trial %0d: %0d frames still expected", trial, env.tx_sb.expected.size()));
    end
    print_sched_summary();
    env.regs.check_read(REG_STREAM_RUNNING, 0, '1, "STREAM_RUNNING after the trials");
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask

  // 256 ABSOLUTE-TIME STREAMS
  tb_sched_rec abs_rec;
  bit [31:0] abs_counts[NUM_TX_STREAMS];
  bit [127:0] abs_first_key[NUM_TX_STREAMS];  // key of the first frame after the event
  longint unsigned abs_first_cycle[NUM_TX_STREAMS];  // and its launch cycle
  int abs_streams = NUM_TX_STREAMS;  // streams 0 to abs_streams - 1 are checked
  int abs_rec_earlier;  // frames recorded before the last clear

  // Bits of a count, at least one
  static function int count_bits(longint unsigned count);
    int b = 1;
    while (b < 64 && (count >> b) != 0) b++;
    return b;
  endfunction

  // Cycles within which every stream loaded by one event is resolved
  static function longint unsigned resolve_bound(longint unsigned largest_count);
    return 512 + 17 * (2 * longint'(count_bits(largest_count)) + 24);
  endfunction

  function bit [127:0] abs_period_arg(longint unsigned fallback_ns);
    longint unsigned period_ns;
    if (!$value$plusargs("PERIOD_NS=%d", period_ns)) period_ns = fallback_ns;
    return ns_units(period_ns);
  endfunction

  // Every stream in mode 3 with 64-byte frames, keys spread evenly over one period
  task abs_all_program(bit [127:0] start, bit [127:0] period);
    env.bus.random_timing = 0;
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = new();
      c.set_absolute(64, start + (period / NUM_TX_STREAMS) * s, period);
      c.word[W_FIRST_SEQ] = 32'(s << 20);
      c.set_builder(1, 1, 0, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 1));
      env.program_stream(s, c);
    end
    env.bus.random_timing = 1;
  endtask

  task abs_all_counts();
    for (int s = 0; s < abs_streams; s++) begin
      env.regs.write(REG_ABS_SKIP_SELECT, s);
      env.regs.read(REG_ABS_SKIP_COUNT, abs_counts[s]);
    end
  endtask

  // The scoreboard cannot follow the launch order of an overbooked port, so frames are only
  // recorded from here on and checked by abs_all_check
  function void abs_all_record();
    abs_rec = new(env.model, env.model.cfg[0]);
    env.tx_mon.sinks = {abs_rec};
  endfunction

  // Waits until every stream has sent a frame at or after a cycle, for at most limit cycles
  task abs_all_wait(longint unsigned from_cycle, int limit);
    bit seen[NUM_TX_STREAMS];
    int missing = abs_streams;
    int index = 0;
    for (int waited = 0; missing > 0 && waited < limit; waited += 100) begin
      env.wait_cycles(100);
      for (; index < abs_rec.sent.size(); index++)
      if (abs_rec.sent[index].cycle >= from_cycle && abs_rec.sent[index].stream < abs_streams &&
          !seen[abs_rec.sent[index].stream]) begin
        seen[abs_rec.sent[index].stream] = 1;
        missing--;
      end
    end
    tb_report::check(missing == 0, $sformatf(
                     "[sched] %0d streams sent nothing within %0d cycles after cycle %0d",
                     missing,
                     limit,
                     from_cycle
                     ));
  endtask

  // Key of frame j of stream s. Frames before first_new keep the keys of the old period. A
  // reload keys the first new frame at the last old key plus the new period and the indices it
  // skipped, and a stream with no key yet at START plus its skipped indices.
  function bit [127:0] abs_all_key(int s, int j, int first_new, bit [31:0] count_before,
                                   bit [127:0] period_before, bit [127:0] period_after);
    tb_stream_cfg c = env.model.cfg[s];
    longint unsigned added = longint'(abs_counts[s]) - longint'(count_before);
    if (j < first_new) return c.start_time() + 128'(longint'(j) + longint'(count_before)) * period_before;
    if (first_new == 0)
      return c.start_time() + period_after * 128'(longint'(abs_counts[s]) + longint'(j));
    return c.start_time() + period_before * 128'(longint'(first_new - 1) + longint'(count_before)) +
        period_after * 128'(1 + added + longint'(j - first_new));
  endfunction

  // Frames of a stream released before a commit: those keyed within the lookahead at the
  // commit's first possible cycle surely are, and those keyed past it at its last possible
  // cycle surely are not. A frame in between may be either, which the launches decide.
  function int abs_released_before(int s, bit [31:0] count_before, bit [127:0] period_before,
                                   longint unsigned cycle);
    tb_stream_cfg c = env.model.cfg[s];
    bit [127:0] limit = env.tod.at(cycle + LOOKAHEAD_BYTES / WORD_BYTES);
    longint signed indices;
    if (limit < c.start_time()) return 0;
    indices = longint'((limit - c.start_time()) / period_before) + 1 - longint'(count_before);
    return (indices < 0) ? 0 : int'(indices);
  endfunction

  // Whether the first key after a load skipped too few indices or too many: a candidate is
  // skipped only when earlier than T(c) plus the threshold, and a skip ends at the first key
  // at or after T(c) + 2,400 ns, for some c from earliest to latest
  function bit [1:0] abs_all_window(bit [127:0] first_key, longint unsigned added,
                                    bit [127:0] period, bit [127:0] threshold,
                                    bit [127:0] earliest, bit [127:0] latest);
    bit [127:0] candidate = first_key - period * 128'(added);
    if (added == 0) return {1'b0, candidate < earliest + threshold};
    return {candidate >= latest + threshold ||
                first_key - period >= latest + ns_units(ABS_START_SKIP_NS),
            first_key < earliest + ns_units(ABS_START_SKIP_NS)};
  endfunction

  // Checks every recorded frame of every stream against its key. Before the event a frame is
  // keyed at START + (j + counts_before) * period_before. After a start, SET or STEP the first
  // frame J after the event is keyed at START + (J + counts) * period_after. After a commit
  // it is keyed at the last released key plus (1 + counts - counts_before) * period_after. For
  // a SET or STEP a frame is after the event when it launches at or after split_cycle, and for
  // a commit when it was not released before the commit.
  //
  // The load that follows the event compares its candidate (START, or the last key plus the
  // period) with T(c), c at most B cycles after the event. It skips only a candidate earlier
  // than T(c) plus 2,400 ns at a start, or 1,000 ns at a reload, and then every index keyed
  // before T(c) plus 2,400 ns.
  task abs_all_check(string what, bit [31:0] counts_before[NUM_TX_STREAMS],
                     bit [127:0] period_before, bit [127:0] period_after,
                     longint unsigned event_first, longint unsigned event_last,
                     longint unsigned split_cycle, bit by_commit, bit start_load = 0);
    int frames[NUM_TX_STREAMS][$];
    int first_j[NUM_TX_STREAMS];
    int last_j[NUM_TX_STREAMS];
    longint unsigned largest = 0;
    longint unsigned bound;
    longint unsigned slowest = 0;
    longint unsigned resolved = 0;
    int slowest_stream = 0;
    int errors = 0;
    int too_few = 0;
    int too_late = 0;
    int undecided = 0;
    int shown = 0;
    real worst_late = 0.0;
    foreach (last_j[s]) begin
      last_j[s]  = -1;
      first_j[s] = -1;
    end
    for (int s = 0; s < abs_streams; s++) begin
      longint unsigned added = longint'(abs_counts[s]) - longint'(counts_before[s]);
      if (added > largest) largest = added;
    end
    bound = resolve_bound(largest);

    // sequences without a gap
    foreach (abs_rec.sent[i]) begin
      tb_sched_rec::sent_t f = abs_rec.sent[i];
      int j;
      if (f.stream >= abs_streams) continue;
      j = int'(f.seq - env.model.cfg[f.stream].word[W_FIRST_SEQ]);
      if ((last_j[f.stream] >= 0 && j != last_j[f.stream] + 1) || (last_j[f.stream] < 0 && j < 0)) begin
        if (errors++ < 10)
          tb_report::error($sformatf("[sched] %s: stream %0d sends seq 0x%08x after frame %0d",
                                     what, f.stream, f.seq, last_j[f.stream]));
        continue;
      end
      last_j[f.stream] = j;
      frames[f.stream].push_back(i);
    end

    // first frame after the event
    for (int s = 0; s < abs_streams; s++) begin
      if (!by_commit) begin
        for (int n = 0; n < frames[s].size(); n++)
        if (abs_rec.sent[frames[s][n]].cycle >= split_cycle) begin
          first_j[s] = int'(abs_rec.sent[frames[s][n]].seq - env.model.cfg[s].word[W_FIRST_SEQ]);
          break;
        end
      end else begin
        int low = abs_released_before(s, counts_before[s], period_before, event_first - 32);
        int high = abs_released_before(s, counts_before[s], period_before, event_last + 32);
        int fewest = -1;
        if (low != high) undecided++;
        for (int first_new = low; first_new <= high; first_new++) begin
          int faults = 0;
          bit [127:0] threshold = ns_units((first_new == 0) ? ABS_START_SKIP_NS : ABS_RELOAD_SKIP_NS);
          for (int n = 0; n < frames[s].size(); n++) begin
            tb_sched_rec::sent_t f = abs_rec.sent[frames[s][n]];
            int j = int'(f.seq - env.model.cfg[s].word[W_FIRST_SEQ]);
            if (env.tod.column_units(f.cycle, f.column) <
                abs_all_key(s, j, first_new, counts_before[s], period_before, period_after))
              faults++;
          end
          if (abs_all_window(abs_all_key(s, first_new, first_new, counts_before[s], period_before,
                                         period_after),
                             longint'(abs_counts[s]) - longint'(counts_before[s]), period_after,
                             threshold, env.tod.at(event_first),
                             env.tod.at(event_last + bound)) != 0)
            faults++;
          if (fewest < 0 || faults < fewest) begin
            fewest = faults;
            first_j[s] = first_new;
          end
        end
        if (last_j[s] < first_j[s]) first_j[s] = -1;
      end
    end

    // every frame at or after its key
    for (int s = 0; s < abs_streams; s++)
    for (int n = 0; n < frames[s].size(); n++) begin
      tb_sched_rec::sent_t f = abs_rec.sent[frames[s][n]];
      bit [127:0] launch = env.tod.column_units(f.cycle, f.column);
      int j = int'(f.seq - env.model.cfg[s].word[W_FIRST_SEQ]);
      int first_new = (first_j[s] < 0) ? last_j[s] + 1 : first_j[s];
      bit [127:0] key = abs_all_key(s, j, first_new, counts_before[s], period_before,
                                    period_after);
      if (j == first_j[s]) begin
        abs_first_key[s]   = key;
        abs_first_cycle[s] = f.cycle;
      end
      if (launch < key) begin
        if (errors++ < 10)
          tb_report::error($sformatf(
                           "[sched] %s: stream %0d seq 0x%08x starts %0d units before its key (cycle %0d)",
                           what, f.stream, f.seq, key - launch, f.cycle));
      end else if (j == first_j[s]) begin
        real late = real'(launch - key) / 4294967296.0;
        if (late > worst_late) worst_late = late;
      end

      // a new frame that starts before the key of its index on the old period, within the
      // 2,400 ns after the commit, where a split by launch time would take it for an old one
      if (by_commit && j >= first_j[s] && first_j[s] > 0 &&
          launch < env.tod.at(event_first) + ns_units(ABS_START_SKIP_NS) && launch < abs_all_key(
              s, j, j + 1, counts_before[s], period_before, period_after) && shown++ < 40)
        $display(
            "[sched] %s: stream %0d seq 0x%08x (cycle %0d) starts %0.2f ns after its key and %0.2f ns before the old period's key",
            what, s, f.seq, f.cycle, real'(launch - key) / 4294967296.0,
            real'(abs_all_key(s, j, j + 1, counts_before[s], period_before, period_after) - launch) /
                4294967296.0);
    end

    // the load's skip: a candidate skipped only when due, and then to the limit
    for (int s = 0; s < abs_streams; s++) begin
      longint unsigned added = longint'(abs_counts[s]) - longint'(counts_before[s]);
      bit first_load = start_load || (by_commit && first_j[s] == 0);
      bit [127:0] threshold = ns_units(first_load ? ABS_START_SKIP_NS : ABS_RELOAD_SKIP_NS);
      bit [127:0] earliest = env.tod.at(event_first);
      bit [127:0] latest = env.tod.at(event_last + bound);
      bit [127:0] candidate;
      bit few;
      bit many;
      if (first_j[s] < 0) begin
        if (errors++ < 10)
          tb_report::error($sformatf("[sched] %s: stream %0d never ran again", what, s));
        continue;
      end
      candidate = abs_first_key[s] - period_after * 128'(added);
      {many, few} = abs_all_window(abs_first_key[s], added, period_after, threshold, earliest,
                                   latest);
      if (few) too_few++;
      if (many) too_late++;
      if (abs_first_key[s] > env.tod.at(event_last) + ns_units(ABS_START_SKIP_NS) + period_after) begin
        longint unsigned needed = longint'((abs_first_key[s] - env.tod.at(event_last) -
                                            ns_units(ABS_START_SKIP_NS) - period_after) /
                                           128'(env.tod.inc_at(event_last)));
        if (needed > resolved) resolved = needed;
      end
      if ((few || many) && errors++ < 10)
        tb_report::error($sformatf(
                         "[sched] %s: stream %0d skip count %0d (%0d added) puts its first key %0d ns after the event, candidate %0d ns (bound %0d cycles)",
                         what, s, abs_counts[s], added,
                         longint'((abs_first_key[s] - earliest) >> 32),
                         longint'((candidate - earliest) >> 32), bound));
      if (abs_first_cycle[s] - event_first > slowest) begin
        slowest = abs_first_cycle[s] - event_first;
        slowest_stream = s;
      end
    end
    $display("[sched] %s: %0d frames, largest count added %0d (%0d bits), bound %0d cycles", what,
             abs_rec.sent.size(), largest, count_bits(largest), bound);
    if (by_commit)
      $display("[sched] %s: %0d streams with a frame keyed at the release limit during the commit",
               what, undecided);
    $display(
        "[sched] %s: last stream to run again is %0d, launched %0d cycles after the event; largest lateness of a first frame %0.2f ns",
        what, slowest_stream, slowest, worst_late);
    $display(
        "[sched] %s: first keys show every stream resolved within %0d cycles (bound %0d); %0d streams skipped too few keys, %0d too many",
        what, resolved, bound, too_few, too_late);
    tb_report::check(errors == 0, $sformatf("[sched] %s: %0d errors", what, errors));
  endtask

  // Stops every stream and checks the transmit counters against the recorded frames
  task abs_all_finish(int frames_before);
    bit [63:0] value[PC_COUNT];
    env.regs.stream_cmd(0, STREAM_OP_STOP, 1);
    env.wait_cycles(3000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, '1, "STREAM_RUNNING after the stop of every stream");
    env.regs.snapshot_counters(value);
    tb_report::check(
        value[PC_TX_FRAMES] == 64'(frames_before + abs_rec_earlier +
                                                 abs_rec.sent.size() + abs_rec.unreadable),
        $sformatf(
        "[counters] TX_FRAMES reads %0d, %0d frames seen",
        value[PC_TX_FRAMES],
        frames_before + abs_rec_earlier + abs_rec.sent.size() + abs_rec.unreadable
        ));
    tb_report::check(abs_rec.unreadable == 0, "[sched] frames without a signature");
  endtask

  // A SET or STEP pended over a wait that an overbooked port may stretch
  task abs_all_tod(tb_tod_model::command_e kind, longint signed a, longint signed b,
                   output longint unsigned response);
    if (kind == tb_tod_model::CMD_SET) begin
      env.regs.write(REG_TOD_SET_SEC, 32'(a));
      env.regs.write(REG_TOD_SET_NS, 32'(b));
    end else begin
      env.regs.write(REG_TOD_STEP_SEC, 32'(a));
      env.regs.write(REG_TOD_STEP_NS, 32'(b));
    end
    env.regs.write(REG_TOD_CMD, (kind == tb_tod_model::CMD_SET) ? TOD_CMD_SET : TOD_CMD_STEP);
    response = env.bus.last_write_resp_cycle;
    env.tod.pend(kind, env.bus.last_write_addr_cycle, response + 200_000, a, b);
    $display("[sched] %s %0d %0d written, response in cycle %0d", kind.name(), a, b, response);
  endtask

  // Common start: the time of day set, one settling stream, then 256 streams keyed from
  // start_ahead ns after the time of the start on, started together
  task abs_all_begin(bit [127:0] period, longint signed start_ahead_ns, output int frames_before,
                     output longint unsigned start_response);
    bit [127:0] start;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 2_000);
    env.regs.write(REG_TOD_SET_NS, 400_000_000);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 2_000, 400_000_000);
    settle_tod();
    frames_before = env.tx_sb.matched;
    abs_all_program(0, period);
    commit_sched();
    start = (start_ahead_ns >= 0) ? tod_now() + ns_units(start_ahead_ns) :
        tod_now() - ns_units(-start_ahead_ns);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      c.set_start_time(start + (period / NUM_TX_STREAMS) * s);
    end
    env.bus.random_timing = 0;
    for (int s = 0; s < NUM_TX_STREAMS; s++)
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
        env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w),
                       env.model.cfg[s].sched_ext[w]);
    env.bus.random_timing = 1;
    commit_sched();
    abs_all_record();
    env.regs.set_start_key(0);
    env.regs.stream_cmd(0, STREAM_OP_START, 1);
    start_response = env.bus.last_write_resp_cycle;
  endtask

  // SKIP SEARCH WITH 256 STREAMS: STEP FORWARD
  // A STEP of +1 s with every stream running: each skips the keys the step passed, counts
  // them, and runs again within the bound of its largest count
  task test_sched_abs_step_all();
    bit [127:0] period = abs_period_arg(1000);
    bit [31:0] counts_before[NUM_TX_STREAMS];
    int frames_before;
    longint unsigned response;
    longint unsigned applied;
    abs_all_begin(period, 40_000, frames_before, response);
    abs_all_wait(response, 100_000);
    env.wait_cycles(2000);
    abs_all_counts();
    counts_before = abs_counts;
    abs_all_tod(tb_tod_model::CMD_STEP, 1, 0, response);
    wait_tod_placed(200_000);
    applied = env.tod.epochs[$].cycle;
    abs_all_wait(applied + 900, 200_000);
    abs_all_counts();
    abs_all_check("STEP +1 s", counts_before, period, period, applied, applied, applied + 900, 0,
                  0);
    abs_all_finish(frames_before);
  endtask

  // SKIP SEARCH WITH 256 STREAMS: SET BACK, THEN FORWARD
  // A SET back by 1 s holds every stream and skips nothing; a SET forward past the old time by
  // 20 us then skips the keys passed since and every stream runs again within the bound
  task test_sched_abs_set_all();
    bit [127:0] period = abs_period_arg(1000);
    bit [31:0] counts_before[NUM_TX_STREAMS];
    bit [127:0] target;
    bit [95:0] target_ns;
    int frames_before;
    int late_frames = 0;
    longint unsigned response;
    longint unsigned applied;
    abs_all_begin(period, 40_000, frames_before, response);
    abs_all_wait(response, 100_000);
    env.wait_cycles(2000);
    abs_all_counts();
    counts_before = abs_counts;

    // back by 1 s: nothing launches after the SET and nothing is skipped
    target = tod_now() - ns_units(NS_PER_SEC);
    target_ns = 96'(target >> 32);
    abs_all_tod(tb_tod_model::CMD_SET, longint'(target_ns / NS_PER_SEC),
                longint'(target_ns % NS_PER_SEC), response);
    env.wait_cycles(10_000);
    check_tod_reads();
    tb_report::check(!env.tod.pending, "[sched] the backward SET was not placed by a read");
    applied = env.tod.epochs[$].cycle;
    env.wait_cycles(5000);
    foreach (abs_rec.sent[i]) if (abs_rec.sent[i].cycle >= applied) late_frames++;
    tb_report::check(
        late_frames == 0, $sformatf(
        "[sched] %0d frames launched after the backward SET in cycle %0d", late_frames, applied));
    abs_all_counts();
    foreach (abs_counts[s])
      if (abs_counts[s] != counts_before[s])
        tb_report::error($sformatf(
                         "[sched] stream %0d counts %0d after the backward SET, %0d before",
                         s,
                         abs_counts[s],
                         counts_before[s]
                         ));

    // forward to 20 us past the time before the first SET
    target = tod_now() + ns_units(NS_PER_SEC + 20_000);
    target_ns = 96'(target >> 32);
    abs_all_tod(tb_tod_model::CMD_SET, longint'(target_ns / NS_PER_SEC),
                longint'(target_ns % NS_PER_SEC), response);
    wait_tod_placed(200_000);
    applied = env.tod.epochs[$].cycle;
    abs_all_wait(applied + 900, 200_000);
    abs_all_counts();
    abs_all_check("SET back 1 s and forward", counts_before, period, period, applied, applied,
                  applied + 900, 0, 0);
    abs_all_finish(frames_before);
  endtask

  // SKIP SEARCH WITH 256 STREAMS: START 10 S IN THE PAST
  task test_sched_abs_start_past();
    bit [127:0] period = abs_period_arg(1000);
    bit [31:0] counts_before[NUM_TX_STREAMS];
    int frames_before;
    longint unsigned response;
    foreach (counts_before[s]) counts_before[s] = 0;
    abs_all_begin(period, -64'sd10_000_000_000, frames_before, response);
    abs_all_wait(response, 200_000);
    abs_all_counts();
    // the command acts a few cycles after its response, taken here as at most 16
    abs_all_check("start 10 s in the past", counts_before, period, period, response, response + 16,
                  0, 0, 1);
    abs_all_finish(frames_before);
  endtask

  // SKIP SEARCH WITH 256 STREAMS: A COMMIT THAT SHORTENS ABS_PERIOD
  // Every stream runs at 2 us, which the port carries, and a commit moves all of them to the
  // shorter period: the keys passed before each reload are skipped and counted
  task test_sched_abs_commit_all();
    bit [127:0] period_old = ns_units(2000);
    bit [127:0] period = abs_period_arg(1000);
    bit [31:0] counts_before[NUM_TX_STREAMS];
    bit [95:0] total_ns = 96'(period >> 32);
    int frames_before;
    longint unsigned response;
    longint unsigned first;
    abs_all_begin(period_old, 40_000, frames_before, response);
    abs_all_wait(response, 100_000);
    env.wait_cycles(2000);
    abs_all_counts();
    counts_before = abs_counts;
    env.bus.random_timing = 0;
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      c.sched_ext[X_ABS_PERIOD_SEC]  = 32'(total_ns / NS_PER_SEC);
      c.sched_ext[X_ABS_PERIOD_NS]   = 32'(total_ns % NS_PER_SEC);
      c.sched_ext[X_ABS_PERIOD_FRAC] = period[31:0];
      for (int w = X_ABS_PERIOD_SEC; w <= X_ABS_PERIOD_FRAC; w++)
      env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
    end
    env.bus.random_timing = 1;
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
    first = env.bus.last_write_addr_cycle;
    response = env.bus.last_write_resp_cycle;
    env.regs.wait_commit_idle();
    abs_all_wait(response + 1000, 200_000);
    abs_all_counts();
    abs_all_check("commit to the shorter period", counts_before, period_old, period, first,
                  response + 16, 0, 1);
    abs_all_finish(frames_before);
  endtask

  // SKIP COUNT BEYOND 32 BITS
  // Starts 10^10, 2^32 + 5 and 2^32 - 3 periods in the past: the first two counts saturate at
  // 2^32 - 1, the third is exact, and every stream goes on from the index after its skips
  task test_sched_abs_skip_sat();
    tb_tx_desc plan[$];
    bit [127:0] periods[3];
    longint unsigned behind[3] = '{64'd10_000_000_000, 64'h1_0000_0005, 64'hFFFF_FFFD};
    longint unsigned k[3];
    longint unsigned first;
    longint unsigned last;
    longint unsigned key;
    bit [127:0] base;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 3_000_000);
    env.regs.write(REG_TOD_SET_NS, 0);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 3_000_000, 0);
    settle_tod();

    env.program_stream(3, fixed_gap_cfg(64, 1000, 0, 0, 2));
    for (int s = 0; s < 3; s++) begin
      tb_stream_cfg c = new();
      periods[s] = ns_units(100_000 + 1_000 * s) | 128'(32'h1357_9BDF * (s + 1));
      c.set_absolute(96 + 32 * s, 0, periods[s]);
      c.word[W_FIRST_SEQ] = 32'(s << 24);
      c.set_builder(1, 1, s % 2, s, (s == 1) ? 46 : 42, 0, 31'(s + 7));
      env.program_stream(s, c);
    end
    commit_sched();
    key = env.safe_start_key();
    plan_frames(3, key, 20_000, plan);
    expect_more(plan);
    env.start_stream(3, key);

    // start times written last, 30 us after the time of the starts plus whole periods back
    plan = {};
    base = tod_now() + ns_units(ABS_START_SKIP_NS + 30_000);
    for (int s = 0; s < 3; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      c.set_start_time(base + ns_units(3_000 * s) - 128'(behind[s]) * periods[s]);
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
      env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
    end
    commit_sched();
    first = vif.cyc;
    for (int s = 0; s < 3; s++) start_timed(s);
    last = env.bus.last_write_resp_cycle + 16 + resolve_bound(64'd10_000_000_000);
    for (int s = 0; s < 3; s++) begin
      k[s] =
          tb_model::abs_index_at(env.model.cfg[s], env.tod.at(first) + ns_units(ABS_START_SKIP_NS));
      tb_report::check(k[s] == behind[s] && tb_model::abs_index_at(
                       env.model.cfg[s], env.tod.at(last) + ns_units(ABS_START_SKIP_NS)) == k[s],
                       $sformatf("[sched] test setup: stream %0d skips %0d", s, k[s]));
      resume_abs(s, 0, k[s], 4, plan);
    end
    expect_more(plan);
    wait_gated(12, 200_000);
    check_skip_count(0, 32'hFFFF_FFFF);
    check_skip_count(1, 32'hFFFF_FFFF);
    check_skip_count(2, 32'hFFFF_FFFD);

    // a saturated count stays saturated through a STEP that skips more, sized so that no key
    // lies between the new time and the latest skip limit
    begin
      longint unsigned applied;
      longint unsigned step_ns = 1_000_000;
      bit quiet = 0;
      while (!quiet) begin
        quiet = 1;
        for (int s = 0; s < 3; s++)
        quiet &= tb_model::abs_index_at(
            env.model.cfg[s], env.tod.at(vif.cyc) + ns_units(step_ns)
        ) == tb_model::abs_index_at(
            env.model.cfg[s],
            env.tod.at(
                vif.cyc + 100 + resolve_bound(16)
            ) + ns_units(
                step_ns + ABS_START_SKIP_NS)
        );
        if (!quiet) step_ns += 5_000;
      end
      abs_step(0, step_ns, applied);
      plan = {};
      for (int s = 0; s < 3; s++) begin
        longint unsigned next = tb_model::abs_index_at(
            env.model.cfg[s], env.tod.at(applied) + ns_units(ABS_START_SKIP_NS)
        );
        tb_report::check(
            next == tb_model::abs_index_at(
            env.model.cfg[s], env.tod.at(applied + resolve_bound(16)) + ns_units(ABS_START_SKIP_NS)
            ) && next == tb_model::abs_index_at(env.model.cfg[s], env.tod.at(applied)), $sformatf(
            "[sched] test setup: a key of stream %0d next to the STEP's skip limit", s));
        k[s] = next;
        resume_abs(s, 4, next, 3, plan);
        replace_stream(s, plan);
        plan = {};
      end
    end
    wait_gated(21, 200_000);
    check_skip_count(0, 32'hFFFF_FFFF);
    check_skip_count(1, 32'hFFFF_FFFF);
    check_skip_count(2, 32'hFFFF_FFFF);
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.regs.stream_cmd(2, STREAM_OP_STOP);
    env.regs.stream_cmd(3, STREAM_OP_STOP);
    env.tx_sb.stop_stream(3);
    env.wait_cycles(1500);
    for (int s = 0; s < 4; s++) env.tx_sb.trim_stream(s);
    print_sched_summary();
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra");
    env.check_port_counters(0);  // the seconds moved
  endtask

  // KEYS, SKIPS AND STOP ACROSS THE 2^32 S WRAP
  // The time of day runs into the wrap of its seconds with absolute-time keys on both sides,
  // an absolute-time STOP just after it, and timed starts and stops of fixed-gap streams on
  // either side. Then a STEP of +1 ms across the wrap skips and counts the passed keys.
  task test_sched_tod_wrap();
    tb_tx_desc plan[$];
    tb_stream_cfg c;
    bit [127:0] wrap = tod_units(64'h1_0000_0000, 0);
    bit [127:0] period;
    bit [127:0] target;
    longint unsigned applied;
    longint unsigned next_k;
    longint unsigned write_cycle;
    longint unsigned step_ns;
    longint unsigned key;
    int unsigned gated_before;
    int unsigned sent;
    env.loop_on = 0;
    setup_traffic();
    tb_stream_cfg::wrap_pivot = 32'h8000_0000;
    env.regs.write(REG_TOD_SET_SEC, 32'hFFFF_FFFF);
    env.regs.write(REG_TOD_SET_NS, 999_700_000);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 64'hFFFF_FFFF, 999_700_000);
    settle_tod();

    c = new();
    c.set_absolute(128, wrap - ns_units(20_000) + 128'h1234_5678, ns_units(3_000) | 128'h9E37_79B9);
    c.word[W_REPEAT] = 16;
    c.word[W_FIRST_SEQ] = 32'hFFFF_FFF8;
    c.set_builder(1, 1, 1, 0, 42, 0, 31'h17);
    env.program_stream(0, c);
    c = new();
    c.set_absolute(64, wrap - ns_units(10_000), ns_units(2_000));
    c.word[W_TIME_CTRL] = 2;
    c.set_stop_time(wrap + ns_units(11_000));
    c.word[W_FIRST_SEQ] = 32'h200;
    c.set_builder(1, 1, 0, 2, 42, 0, 31'h19);
    env.program_stream(2, c);
    c = fixed_gap_cfg(64, 2000, 0, 32'h300, 3);
    c.word[W_TIME_CTRL] = 3;
    c.set_start_time(wrap + ns_units(5_000) + 128'h8000_0000);
    c.set_stop_time(wrap + ns_units(30_000));
    env.program_stream(3, c);
    c = fixed_gap_cfg(96, 3000, 0, 32'h400, 1);
    c.word[W_TIME_CTRL] = 3;
    c.set_start_time(wrap - ns_units(15_000));
    c.set_stop_time(wrap + ns_units(12_000));
    env.program_stream(4, c);
    commit_sched();
    tb_report::check(tod_now() + ns_units(40_000) < wrap - ns_units(20_000),
                     "[sched] test setup: the wrap is too close for the first keys");
    plan_frames(0, 0, 16, plan);
    plan_frames(2, 0, 40, plan);
    plan_frames(3, 0, 1000, plan);
    plan_frames(4, 0, 1000, plan);
    $display("[sched] before the wrap: %0d frames planned, stream 2 stops after %0d", plan.size(),
             env.model.cfg[2].stop_time() > wrap);
    expect_more(plan);
    start_timed(0);
    start_timed(2);
    start_timed(3);
    start_timed(4);
    drain_tx(200_000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h1D, "STREAM_RUNNING after the wrap");
    for (int s = 0; s < 5; s++) if (s != 1) check_skip_count(s, 0);

    // a second approach to the wrap, crossed by a STEP of about +1 ms
    env.regs.write(REG_TOD_SET_SEC, 32'hFFFF_FFFF);
    env.regs.write(REG_TOD_SET_NS, 999_800_000);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 64'hFFFF_FFFF, 999_800_000);
    settle_tod();
    period = ns_units(10_000) | 128'h0000_0003;
    c = new();
    c.set_absolute(200, tod_now() + ns_units(30_000), period);
    c.word[W_TIME_CTRL] = 2;
    c.set_stop_time(wrap + ns_units(1_100_000));
    c.word[W_FIRST_SEQ] = 32'h1000;
    c.set_builder(1, 1, 1, 1, 46, 0, 31'h23);
    env.program_stream(1, c);
    // a fixed-gap stream whose stamps place the STEP before the next absolute-time frame
    env.program_stream(5, fixed_gap_cfg(64, 600, 0, 32'h500, 2));
    commit_sched();
    plan = {};
    plan_frames(1, 0, 200, plan);
    key = env.safe_start_key();
    plan_frames(5, key, 20_000, plan);
    expect_more(plan);
    env.start_stream(5, key);
    gated_before = env.tx_sb.gated_launches;
    start_timed(1);

    // the STEP right after a launch, sized so that the new time lies 4 us after a key, so that
    // no key lies near the skip limit
    while (tod_now() + ns_units(30_000) < wrap) env.wait_cycles(50);
    sent = env.tx_sb.gated_launches;
    while (env.tx_sb.gated_launches == sent) env.wait_cycles(1);
    sent = env.tx_sb.gated_launches - gated_before;
    write_cycle = vif.cyc + 12;
    target = env.tod.at(write_cycle) + ns_units(1_000_000);
    next_k = tb_model::abs_index_at(env.model.cfg[1], target);
    target = env.model.cfg[1].start_time() + 128'(next_k) * period + ns_units(4_000);
    step_ns = longint'((target - env.tod.at(write_cycle)) >> 32);
    abs_step(0, step_ns, applied);
    next_k =
        tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied) + ns_units(ABS_START_SKIP_NS));
    tb_report::check(
        env.tod.at(applied) > wrap && next_k == tb_model::abs_index_at(
        env.model.cfg[1], env.tod.at(applied + resolve_bound(1024)) + ns_units(ABS_START_SKIP_NS)
        ) && next_k == tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied)), $sformatf(
        "[sched] test setup: STEP applied in cycle %0d, next index %0d", applied, next_k));
    plan = {};
    resume_abs(1, sent, next_k, 20, plan);
    replace_stream(1, plan);
    $display("[sched] %0d frames before the STEP, next index %0d, %0d frames before STOP", sent,
             next_k, plan.size());
    wait_gated(gated_before + sent + plan.size(), 100_000);
    env.regs.stream_cmd(5, STREAM_OP_STOP);
    env.tx_sb.stop_stream(5);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(5);
    print_sched_summary();
    check_skip_count(1, 32'(next_k - sent));
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h1F, "STREAM_RUNNING after the STEP");
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra across the wrap");
    tb_stream_cfg::wrap_pivot = 0;
    env.check_port_counters(0);  // the seconds moved
  endtask

  // LAUNCH ERROR NEXT TO THE COLUMN EDGES
  // At the reset increment, ABS_PERIOD is a whole number of increments, so each stream keeps
  // its keys at one phase of the column grid: on each column's time, one to three fraction
  // units after it and one or two before it. A key one unit after column 3 waits for column 0
  // of the next word, INC - 3Q - 1 units later, the largest error the specification allows.
  task test_sched_abs_edges();
    localparam int OFFSETS = 6;
    tb_tx_desc plan[$];
    bit [127:0] inc = 128'(tb_tod_model::RESET_INC);
    bit [127:0] quarter = inc >> 2;
    bit [127:0] period = inc * 3907;
    bit [63:0] bound = 64'(inc - 3 * quarter) - 1;
    longint signed offsets[OFFSETS] = '{0, 1, 2, 3, -1, -2};
    longint unsigned first;
    longint unsigned word0;
    int frames = 20;
    int n_streams = 4 * OFFSETS;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 4321);
    env.regs.write(REG_TOD_SET_NS, 0);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 4321, 0);
    settle_tod();
    for (int s = 0; s < n_streams; s++) begin
      tb_stream_cfg c = new();
      c.set_absolute(64, 0, period);
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = 32'(s << 16);
      c.set_builder(1, 1, s % 2, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 1));
      env.program_stream(s, c);
    end
    commit_sched();

    // start times written last, on words 8 apart from 6,000 cycles ahead
    word0 = vif.cyc + 6000;
    for (int s = 0; s < n_streams; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      int column = s % 4;
      longint signed offset = offsets[s/4];
      bit [127:0] edge_time = env.tod.at(word0 + 8 * longint'(s)) + 128'(column) * quarter;
      c.set_start_time((offset >= 0) ? edge_time + 128'(offset) : edge_time - 128'(-offset));
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
      env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
    end
    commit_sched();
    first = vif.cyc;
    for (int s = 0; s < n_streams; s++) start_timed(s);
    tb_report::check(env.tod.at(env.bus.last_write_resp_cycle + 16 + resolve_bound(1)) + ns_units(
                     ABS_START_SKIP_NS) < env.tod.at(word0),
                     "[sched] test setup: start commands too late for the first keys");
    for (int s = 0; s < n_streams; s++) plan_frames(s, 0, frames, plan);
    expect_more(plan);
    drain_tx(frames * 3907 + 20_000);
    for (int s = 0; s < n_streams; s++) check_skip_count(s, 0);
    print_sched_summary();
    $display(
        "[sched] largest launch error next to the column edges %0d units (%0.12f ns), bound INC - 3Q - 1 = %0d units",
        env.tx_sb.gated_max_error, real'(env.tx_sb.gated_max_error) / 4294967296.0, bound);
    tb_report::check(env.tx_sb.gated_free == n_streams * frames, $sformatf(
                     "[sched] %0d of %0d frames launched on a free port",
                     env.tx_sb.gated_free,
                     n_streams * frames
                     ));
    tb_report::check(
        env.tx_sb.gated_max_error <= bound, $sformatf(
        "[sched] launch error %0d units above the bound of %0d", env.tx_sb.gated_max_error, bound));
    env.check_port_counters();
  endtask

  // SET AND STEP ON AN OVERBOOKED PORT
  // A fixed-gap stream keyed every 72 bytes overbooks the port beside eight absolute-time
  // streams. A STEP and a SET forward take effect no later than 2,600 cycles after their write
  // responses, at the nominal increment and then at 2 ns, the lowest that TOD_INC_NS takes.
  // No frame starts before its key.
  task abs_overbooked_event(string what, tb_tod_model::command_e kind, longint signed a,
                            longint signed b, bit [127:0] period);
    bit [31:0] counts_before[NUM_TX_STREAMS];
    longint unsigned response;
    longint unsigned applied;
    abs_all_counts();
    counts_before = abs_counts;
    abs_rec_earlier += abs_rec.sent.size();
    abs_rec.sent = {};
    abs_all_tod(kind, a, b, response);
    wait_tod_placed(200_000);
    applied = env.tod.epochs[$].cycle;
    $display("[sched] %s applied in cycle %0d, %0d cycles after its write response", what, applied,
             applied - response);
    tb_report::check(applied <= response + 2600, $sformatf(
                     "[sched] %s applied %0d cycles after its write response, bound 2600",
                     what,
                     applied - response
                     ));
    // A frame released before the command that has waited 2,560 cycles loses its gate, but at an
    // increment of 2 ns or more its time-of-day key has passed by then, so no frame is early.
    // Frames freed so start by the port rule, also just after the command. A frame generated
    // again that starts within 900 cycles of it was not skipped, so its key is the same whichever
    // side it is counted on.
    abs_all_wait(applied + 900, 200_000);
    env.wait_cycles(3000);
    abs_all_counts();
    abs_all_check(what, counts_before, period, period, applied, applied, applied + 900, 0, 0);
  endtask

  task test_sched_tod_overbooked();
    bit [127:0] period = ns_units(1_300) | 128'h0000_1001;
    bit [127:0] start;
    bit [127:0] target;
    bit [95:0] target_ns;
    tb_stream_cfg c;
    int frames_before;
    longint unsigned key;
    env.loop_on = 0;
    abs_streams = 8;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 600);
    env.regs.write(REG_TOD_SET_NS, 0);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 600, 0);
    settle_tod();
    frames_before = env.tx_sb.matched;
    env.program_stream(200, fixed_gap_cfg(64, 0, 0, 32'hC8000000, 2));
    for (int s = 0; s < abs_streams; s++) begin
      c = new();
      c.set_absolute(64 + 100 * s, 0, period);
      c.word[W_FIRST_SEQ] = 32'(s << 20);
      c.set_builder(1, 1, 0, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 1));
      env.program_stream(s, c);
    end
    commit_sched();
    start = tod_now() + ns_units(30_000);
    for (int s = 0; s < abs_streams; s++) begin
      c = env.model.cfg[s];
      c.set_start_time(start + (period / abs_streams) * s);
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
      env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
    end
    commit_sched();
    abs_all_record();
    key = env.safe_start_key();
    env.start_stream(200, key);
    for (int s = 0; s < abs_streams; s++) start_timed(s);
    abs_all_wait(vif.cyc, 100_000);
    env.wait_cycles(4000);

    abs_overbooked_event("STEP +10 us", tb_tod_model::CMD_STEP, 0, 10_000, period);
    target = tod_now() + ns_units(5_000);
    target_ns = 96'(target >> 32);
    abs_overbooked_event("SET +5 us", tb_tod_model::CMD_SET, longint'(target_ns / NS_PER_SEC),
                         longint'(target_ns % NS_PER_SEC), period);

    // the lowest increment that the register takes, 2 ns a cycle
    env.regs.write(REG_TOD_INC_FRAC, 0);
    env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                 env.bus.last_write_resp_cycle + 16, longint'({32'd2, 32'd0}), 0);
    env.wait_cycles(20);
    pps_pulse();
    env.wait_cycles(4000);
    abs_overbooked_event("STEP +1 us at 2 ns a cycle", tb_tod_model::CMD_STEP, 0, 1_000, period);
    target = tod_now() + ns_units(8_000);
    target_ns = 96'(target >> 32);
    abs_overbooked_event("SET +8 us at 2 ns a cycle", tb_tod_model::CMD_SET,
                         longint'(target_ns / NS_PER_SEC), longint'(target_ns % NS_PER_SEC), period);
    abs_all_finish(frames_before);
    abs_streams = NUM_TX_STREAMS;
  endtask

  // SET OR STEP 2 TO 4 US BEFORE A TIMED START
  // A parked stream with START 8 us ahead, and a command written when START is 2.2 or 3.6 us
  // away, where frame 0 is placed and not yet released, so the command does not wait for it.
  // Frame 0 never starts before START. When START lies 4,096 ns or more after T(m) it starts
  // at the first column at or after START, since the port is free. Otherwise it starts no
  // later than T(m) + 4,096 ns.
  task test_sched_timed_near_step();
    tb_stream_cfg c;
    int frames_before;
    int errors = 0;
    int trials = 10;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 70);
    env.regs.write(REG_TOD_SET_NS, 999_000_000);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 70, 999_000_000);
    settle_tod();
    frames_before = env.tx_sb.matched;
    for (int s = 0; s < trials; s++) begin
      c = fixed_gap_cfg(64 + 16 * s, 400, 3, 32'(s << 16), s % 4);
      c.word[W_TIME_CTRL] = 1;
      env.program_stream(s, c);
    end
    commit_sched();
    abs_all_record();
    abs_streams = 0;
    for (int trial = 0; trial < trials; trial++) begin
      int kind = trial % 5;
      longint unsigned lead_ns = (trial < 5) ? 2_200 : 3_600;
      longint unsigned response;
      longint unsigned applied;
      longint unsigned written;
      bit [127:0] start;
      bit [127:0] target;
      bit [127:0] launch;
      bit [127:0] previous;
      bit [95:0] target_ns;
      bit exact;
      bit unreleased;
      bit [31:0] status;
      longint unsigned waiting_until = 0;
      longint unsigned settled_by;
      int found = -1;
      string what;
      c = env.model.cfg[trial];
      start = tod_now() + ns_units(8_000) + 128'(32'h1357_9BDF * (trial + 1));
      c.set_start_time(start);
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
      env.regs.write(STREAM_EXT_BASE + 20'(trial * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
      commit_sched();
      start_timed(trial);
      while (tod_now() + ns_units(lead_ns) < start) env.wait_cycles(1);
      case (kind)
        0: begin
          what = "STEP +1 us";
          abs_all_tod(tb_tod_model::CMD_STEP, 0, 1_000, response);
        end
        1: begin
          what = "STEP -10 us";
          abs_all_tod(tb_tod_model::CMD_STEP, -1, 999_990_000, response);
        end
        2, 3: begin
          what = (kind == 2) ? "SET 1 us past START" : "SET 300 ns before START";
          target = (kind == 2) ? start + ns_units(1_000) : start - ns_units(300);
          target_ns = 96'(target >> 32);
          abs_all_tod(tb_tod_model::CMD_SET, longint'(target_ns / NS_PER_SEC),
                      longint'(target_ns % NS_PER_SEC), response);
        end
        default: begin
          what = "STEP -1 us";
          abs_all_tod(tb_tod_model::CMD_STEP, -1, 999_999_000, response);
        end
      endcase
      written = env.bus.last_write_addr_cycle;
      unreleased = start > env.tod.at(response) + ns_units(2_000);

      // STATUS.TOD_WAIT read back to back places m after the last read of 1 and no later
      // than the first read of 0
      do begin
        env.regs.read(REG_STATUS, status, RESP_OKAY, 1);
        if (status[STATUS_TOD_WAIT]) waiting_until = env.bus.last_read_addr_cycle;
      end while (status[STATUS_TOD_WAIT] && vif.cyc < response + 3000);
      settled_by = env.bus.last_read_resp_cycle;
      tb_report::check(!status[STATUS_TOD_WAIT] && waiting_until <= response + 2600, $sformatf(
                       "[sched] trial %0d (%s): STATUS.TOD_WAIT set in cycle %0d, 2,600 after the response is %0d",
                       trial, what, waiting_until, response + 2600));
      wait_tod_placed(100_000);
      env.wait_cycles(3000);

      // T(m) for a SET is placed exactly by the stamps, for a STEP the latest possible m is
      // taken, which moves T(m) by no more than the read's latency
      applied = (kind == 2 || kind == 3) ? env.tod.epochs[$].cycle : settled_by;
      foreach (abs_rec.sent[i])
      if (abs_rec.sent[i].stream == trial && abs_rec.sent[i].seq == c.word[W_FIRST_SEQ]) found = i;
      if (found < 0) begin
        tb_report::error($sformatf("[sched] trial %0d (%s): frame 0 never started", trial, what));
        continue;
      end
      launch = env.tod.column_units(abs_rec.sent[found].cycle, abs_rec.sent[found].column);

      // frame 0 not yet released is removed, so the command never waits for it to start
      if (unreleased && waiting_until >= abs_rec.sent[found].cycle) begin
        errors++;
        tb_report::error($sformatf(
                         "[sched] trial %0d (%s): still waiting in cycle %0d, after frame 0 started in cycle %0d although it was not released",
                         trial, what, waiting_until, abs_rec.sent[found].cycle));
      end
      previous = (abs_rec.sent[found].column == 0) ?
          env.tod.column_units(abs_rec.sent[found].cycle - 1, 3) :
          env.tod.column_units(abs_rec.sent[found].cycle, abs_rec.sent[found].column - 1);
      exact = start >= env.tod.at(applied) + ns_units(4096);
      $display(
          "[sched] trial %0d (%s %0d ns before START): START %0d ns after T(m), frame 0 %0d units after START",
          trial, what, lead_ns, longint'(start - env.tod.at(applied)) >>> 32,
          longint'(launch - start));
      if (launch < start) begin
        errors++;
        tb_report::error($sformatf(
                         "[sched] trial %0d (%s): frame 0 starts %0d units before START",
                         trial,
                         what,
                         start - launch
                         ));
      end else if (exact && previous >= start) begin
        errors++;
        tb_report::error($sformatf(
                         "[sched] trial %0d (%s): frame 0 starts %0d units after START, not at the first column at or after it",
                         trial,
                         what,
                         launch - start
                         ));
      end else if (!exact && launch > env.tod.at(applied) + ns_units(4096)) begin
        errors++;
        tb_report::error($sformatf(
                         "[sched] trial %0d (%s): frame 0 starts %0d ns after T(m), bound 4096 ns",
                         trial,
                         what,
                         longint'((launch - env.tod.at(
                             applied
                         )) >> 32)
                         ));
      end
    end
    env.wait_cycles(3000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h3FF, "STREAM_RUNNING after the timed starts");
    tb_report::check(abs_rec.sent.size() == 3 * trials, $sformatf(
                     "[sched] %0d frames, expected %0d", abs_rec.sent.size(), 3 * trials));
    abs_all_finish(frames_before);
    abs_streams = NUM_TX_STREAMS;
  endtask
