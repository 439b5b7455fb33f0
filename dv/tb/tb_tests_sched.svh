  // SCHEDULER HELPERS
  int mix_shadow_len[MIX_ENTRIES] = '{64, 128, 256, 512, 888, 1024, 1280, 1518};
  int mix_shadow_weight[MIX_ENTRIES] = '{1, 1, 1, 1, 1, 1, 1, 1};

  task write_mix(int lengths[MIX_ENTRIES], int weights[MIX_ENTRIES]);
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      env.regs.write(REG_MIX_LEN + 20'(4 * i), lengths[i]);
      env.regs.write(REG_MIX_WEIGHT + 20'(4 * i), weights[i]);
    end
    mix_shadow_len = lengths;
    mix_shadow_weight = weights;
  endtask

  // STREAM_COMMIT with the mix table, which is shadowed with the stream table
  task commit_sched();
    env.regs.commit_streams();
    env.model.mix_len = mix_shadow_len;
    env.model.mix_weight = mix_shadow_weight;
  endtask

  // Waits until every expected frame has left, then a margin for frames that should not come.
  // With the channel off its queue never empties, so env.drain would wait its whole limit.
  task drain_tx(int limit_cycles, int margin_cycles = 6000);
    int waited = 0;
    while (env.tx_sb.expected.size() != 0 && waited < limit_cycles) begin
      env.wait_cycles(10);
      waited += 10;
    end
    tb_report::check(env.tx_sb.expected.size() == 0, $sformatf(
                     "[tx] %0d expected frames never left the port (%0d seen)",
                     env.tx_sb.expected.size(), env.tx_sb.matched));
    env.wait_cycles(margin_cycles);
  endtask

  task check_skip_count(int stream, bit [31:0] expected_count);
    env.regs.write(REG_ABS_SKIP_SELECT, stream);
    env.regs.check_read(REG_ABS_SKIP_COUNT, expected_count, '1, $sformatf(
                        "ABS_SKIP_COUNT of stream %0d", stream));
  endtask

  function bit [127:0] tod_now();
    return env.tod.at(vif.cyc);
  endfunction

  // Merges new descriptors into the scoreboard's expected frames in key order
  function void expect_more(tb_tx_desc fresh[$]);
    tb_tx_desc all[$];
    all = env.tx_sb.expected;
    foreach (fresh[i]) all.push_back(fresh[i]);
    tb_model::sort_plan(all);
    env.tx_sb.expected = all;
  endfunction

  // Replaces the expected frames of one stream still to come
  function void replace_stream(int stream, tb_tx_desc fresh[$]);
    env.tx_sb.trim_stream(stream);
    expect_more(fresh);
  endfunction

  // A start command whose first key comes from the start time: START_KEY is cleared, so that
  // the immediate-start key never wins
  task start_timed(int stream);
    env.regs.set_start_key(0);
    env.regs.stream_cmd(stream, STREAM_OP_START);
  endtask

  // Resolves a pending time-of-day command by the stamps of a short stream of its own
  task settle_tod(int stream = NUM_TX_STREAMS - 1);
    longint unsigned key;
    env.program_stream(stream, fixed_gap_cfg(64, 200, 6, 0, 2));
    commit_sched();
    key = env.safe_start_key();
    expect_streams('{stream}, '{key}, '{6});
    env.start_stream(stream, key);
    env.drain(20000);
    tb_report::check(!env.tod.pending, "[tod] the pending command was not placed by the stamps");
  endtask

  // Waits until a pending time-of-day command has been placed, for at most limit cycles
  task wait_tod_placed(int limit = 20000);
    int waited = 0;
    while (env.tod.pending && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    tb_report::check(!env.tod.pending, "[tod] a time-of-day command was never seen in a stamp");
  endtask

  // Waits for a count of gated launches, for at most limit cycles
  task wait_gated(int count, int limit);
    int waited = 0;
    while (env.tx_sb.gated_launches < count && waited < limit) begin
      env.wait_cycles(100);
      waited += 100;
    end
    tb_report::check(env.tx_sb.gated_launches >= count, $sformatf(
                     "[sched] %0d absolute-time launches, expected %0d", env.tx_sb.gated_launches, count));
  endtask

  task print_sched_summary();
    env.print_tx_summary();
    $display(
        "[sched] gated launches %0d, on a free port %0d, largest error %0.4f ns, order swaps %0d",
        env.tx_sb.gated_launches, env.tx_sb.gated_free,
        real'(env.tx_sb.gated_max_error) / 4294967296.0, env.tx_sb.order_swaps);
  endtask

  // Frames of one stream from its start, in order
  function void plan_frames(int stream, longint unsigned first_key, int count,
                            ref tb_tx_desc plan[$], input longint unsigned first_index = 0);
    tb_sched_gen g = env.model.sched_start(stream, first_key, vif.cyc, first_index);
    void'(env.model.sched_plan(g, count, plan));
  endfunction

  // BURST MODE
  // Bursts of several sizes and gaps, repeat counts in bursts, time-of-day steps and an
  // increment change in the middle: every key stays in schedule time
  task test_sched_burst();
    tb_tx_desc plan[$];
    longint unsigned base;
    int n_streams = 6;
    int burst_sizes[6] = '{1, 4, 7, 0, 3, 16};
    int bursts[6] = '{20, 6, 4, 12, 10, 3};
    env.loop_on = 0;
    setup_traffic();
    for (int s = 0; s < n_streams; s++) begin
      tb_stream_cfg c = fixed_gap_cfg(64 + 97 * s, 12 + 40 * s, 0, 32'(1000 * s), s % 4);
      c.word[W_GEN_CTRL][1:0] = 2;
      c.word[W_BURST_LEN] = burst_sizes[s];
      c.word[W_BURST_GAP] = (s == 2) ? 5 : 3000 + 1000 * s;
      c.word[W_REPEAT] = bursts[s];
      if (s == 4) c.set_lengths(2, 64, 1518, 32'h1234_5678);
      if (s == 1) begin
        c.word[W_GEN_CTRL][5:4] = 1;
        c.word[W_LEN_B] = 600;
        c.word[W_LEN_STEP] = 111;
      end
      env.program_stream(s, c);
    end
    commit_sched();
    base = env.safe_start_key(1000);
    for (int s = 0; s < n_streams; s++) begin
      int frames = bursts[s] * ((burst_sizes[s] == 0) ? 1 : burst_sizes[s]);
      plan_frames(s, base + longint'(50000 * s), frames, plan);
    end
    expect_more(plan);
    for (int s = 0; s < n_streams; s++) env.start_stream(s, base + longint'(50000 * s));

    // the time of day moves, the bursts do not
    env.wait_cycles(2000);
    env.regs.write(REG_TOD_STEP_SEC, 0);
    env.regs.write(REG_TOD_STEP_NS, 1_000_000);
    tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, 0, 1_000_000);
    env.wait_cycles(2000);
    env.regs.write(REG_TOD_STEP_SEC, 32'hFFFF_FFFF);
    env.regs.write(REG_TOD_STEP_NS, 999_000_000);
    wait_tod_placed();
    tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, -1, 999_000_000);
    env.wait_cycles(2000);
    wait_tod_placed();
    env.regs.write(REG_TOD_INC_FRAC, 32'h9000_0000);
    env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                 env.bus.last_write_resp_cycle + 16, longint'({32'd2, 32'h9000_0000}), 0);
    env.wait_cycles(20);
    pps_pulse();
    env.drain(200000);
    print_sched_summary();
    tb_report::check(!env.tod.pending, "[tod] a time-of-day change was never seen in a stamp");
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h3F, "STREAM_RUNNING after the last bursts");
    env.check_port_counters();
  endtask

  // RANDOM AND WEIGHTED LENGTHS
  // The reset mix table, a reprogrammed one with limits and zero weights, all weights zero, and a
  // restart that draws the same lengths again from the seed
  task test_sched_lengths();
    int n_streams = 8;
    int frames = 50;
    int lengths[MIX_ENTRIES] = '{64, 9216, 10000, 40, 777, 1518, 65, 300};
    int weights[MIX_ENTRIES] = '{5, 1, 1, 2, 0, 9, 3, 255};
    int zero[MIX_ENTRIES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    env.loop_on = 0;
    setup_traffic();
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      env.regs.check_read(REG_MIX_LEN + 20'(4 * i), MIX_RESET_LEN[i], 32'h3FFF, "MIX_LEN reset");
      env.regs.check_read(REG_MIX_WEIGHT + 20'(4 * i), 1, 32'hFF, "MIX_WEIGHT reset");
    end
    for (int phase = 0; phase < 3; phase++) begin
      tb_tx_desc plan[$];
      longint unsigned base;
      if (phase == 1) write_mix(lengths, weights);
      if (phase == 2) write_mix(lengths, zero);
      for (int s = 0; s < n_streams; s++) begin
        tb_stream_cfg c;
        if (s % 2 == 0) begin
          c = new();
          c.set_rate(longint'(24000 + 1500 * s), 7, 13, 64);
          c.word[W_FIRST_SEQ] = 32'(s << 20);
          c.set_builder(1, 1, s % 4 == 0, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 1));
        end else c = fixed_gap_cfg(64, 16000 + 1000 * s, 0, 32'(s << 20), s % 4);
        c.word[W_REPEAT] = frames;
        case (s)
          0: c.set_lengths(2, 64, 9216, 32'hACE1_0001);
          1: c.set_lengths(2, 100, 103, 32'h0000_0003);
          2: c.set_lengths(3, 200, 0, 32'h89AB_CDEF);
          3: c.set_lengths(3, 1000, 0, 32'h1);
          4: c.set_lengths(2, 500, 200, 32'h5555);  // LEN_B below LEN_A: fixed
          5: c.set_lengths(2, 20, 70, 32'h0);  // seed 0 acts as 1, short lengths limited
          6: c.set_lengths(2, 9000, 12000, 32'hFFFF_FFFF);  // long lengths limited
          default: begin
            c.word[W_GEN_CTRL][5:4] = 1;
            c.word[W_LEN_A] = 64;
            c.word[W_LEN_B] = 1500;
            c.word[W_LEN_STEP] = 333;
            c.word[W_LEN_SEED] = 32'h77;
          end
        endcase
        env.program_stream(s, c);
      end
      commit_sched();
      base = env.safe_start_key(1000);
      for (int s = 0; s < n_streams; s++) plan_frames(s, base + longint'(211 * s), frames, plan);
      expect_more(plan);
      for (int s = 0; s < n_streams; s++) env.start_stream(s, base + longint'(211 * s));

      // a restart draws from the seed again
      if (phase == 0) begin
        tb_tx_desc again[$];
        longint unsigned key;
        while (env.tx_sb.matched < 40) env.wait_cycles(10);
        env.regs.stream_cmd(0, STREAM_OP_STOP);
        env.tx_sb.stop_stream(0);
        env.wait_cycles(1500);
        env.tx_sb.trim_stream(0);
        key = env.safe_start_key();
        plan_frames(0, key, frames, again);
        expect_more(again);
        env.start_stream(0, key);
      end
      env.drain(300000);
    end

    // writes of the mix table and the stream table right behind a commit are kept
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
    env.regs.write(REG_MIX_WEIGHT + 20'(4 * 3), 7, RESP_OKAY, 1);
    env.regs.write(REG_MIX_LEN + 20'(4 * 6), 4321, RESP_OKAY, 1);
    env.regs.write(STREAM_TABLE_BASE + 20'(4 * W_LEN_SEED), 32'h5EED_0003, RESP_OKAY, 1);
    env.regs.wait_commit_idle();
    env.regs.check_read(REG_MIX_WEIGHT + 20'(4 * 3), 7, 32'hFF, "MIX_WEIGHT_3 written behind a commit");
    env.regs.check_read(REG_MIX_LEN + 20'(4 * 6), 4321, 32'h3FFF, "MIX_LEN_6 written behind a commit");
    env.regs.check_read(STREAM_TABLE_BASE + 20'(4 * W_LEN_SEED), 32'h5EED_0003, '1,
                        "LEN_SEED written behind a commit");
    print_sched_summary();
    env.check_port_counters();
  endtask

  // ABSOLUTE-TIME MODE
  // Periods with fractions, keys at every column phase, keys inside the previous frame, a
  // schedule-time stream in the same order, a stop time and a start that skips key indices
  task test_sched_abs();
    tb_tx_desc plan[$];
    bit [127:0] start;
    bit [127:0] period;
    bit [127:0] late_start;
    bit [127:0] late_period;
    longint unsigned first;
    longint unsigned last;
    longint unsigned skip_low;
    longint unsigned skip_high;
    longint unsigned key;
    int frames = 120;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 5);
    env.regs.write(REG_TOD_SET_NS, 123_456_789);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 5, 123_456_789);
    settle_tod();

    start = tod_now() + ns_units(100_000);
    period = ns_units(1000) | 128'h9E37_79B9;
    for (int s = 0; s < 5; s++) begin
      tb_stream_cfg c = new();
      bit [127:0] stream_start = start + ns_units(37 * s);
      bit [127:0] stream_period = period;
      if (s == 1) stream_period = ns_units(1000) | 128'h28F5_C28F;  // a quarter column a period
      if (s == 2) stream_start = start + ns_units(30);  // inside the frame of stream 0
      if (s == 3) stream_period = ns_units(2999) | 128'h0000_0001;
      c.set_absolute((s == 0) ? 1518 : 64 + 111 * s, stream_start, stream_period);
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = 32'(s * 1000);
      c.set_builder(1, 1, s % 2, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 5));
      if (s == 4) begin
        c.word[W_TIME_CTRL] = 2;
        c.set_stop_time(stream_start + 128'(50) * stream_period + ns_units(400));
        c.set_lengths(3, 64, 0, 32'h4242);
      end
      if (s == 3) c.set_lengths(2, 64, 1518, 32'h1357_9BDF);
      env.program_stream(s, c);
    end
    env.program_stream(5, fixed_gap_cfg(200, 2000, 1000, 0, 1));
    commit_sched();
    for (int s = 0; s < 5; s++) plan_frames(s, 0, frames, plan);
    key = env.safe_start_key();
    plan_frames(5, key, 1000, plan);
    expect_more(plan);
    for (int s = 0; s < 5; s++) start_timed(s);
    env.start_stream(5, key);

    // a start time in the past: indices keyed before the command plus 2,400 ns are skipped
    late_period = ns_units(50_000);
    late_start = tod_now() + ns_units(ABS_START_SKIP_NS + 20_000) - 128'(10) * late_period;
    begin
      tb_stream_cfg c = new();
      c.set_absolute(128, late_start, late_period);
      c.word[W_REPEAT] = 8;
      c.set_builder(1, 1, 0, 0, 42, 0, 31'h9);
      env.program_stream(6, c);
    end
    commit_sched();
    first = vif.cyc;
    start_timed(6);
    last = env.bus.last_write_resp_cycle + 16 + ABS_START_LOAD_CYCLES;
    skip_low = tb_model::abs_index_at(env.model.cfg[6], env.tod.at(first) +
                                      ns_units(ABS_START_SKIP_NS));
    skip_high = tb_model::abs_index_at(env.model.cfg[6], env.tod.at(last) +
                                       ns_units(ABS_START_SKIP_NS));
    tb_report::check(skip_low == skip_high, "[sched] test setup: skip count not settled");
    plan = {};
    plan_frames(6, 0, 8, plan, skip_low);
    expect_more(plan);
    env.model.abs_skips[6] = tb_model::skip_count(skip_low);

    while (tod_now() < env.model.cfg[4].stop_time() + ns_units(3000)) env.wait_cycles(100);
    env.regs.check_read(REG_STREAM_RUNNING, 32'h20, 32'h30, "stream 4 after its stop time");
    drain_tx(400000);
    print_sched_summary();
    for (int s = 0; s < 7; s++) check_skip_count(s, env.model.abs_skips[s]);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h7F, "STREAM_RUNNING after the repeat counts");
    tb_report::check(env.tx_sb.gated_free > 0, "no absolute-time frame launched on a free port");
    env.check_port_counters();
  endtask

  // TIMED START AND STOP
  // One parked stream per mode with a start and a stop time, a stop time already passed, then
  // 256 streams with one start time: first launch at the first column at or after the start,
  // frame 0 of every stream in stream order
  task test_sched_timed_start();
    tb_tx_desc plan[$];
    bit [127:0] start;
    int frames = 3;
    env.loop_on = 0;
    setup_traffic();
    start = tod_now() + ns_units(200_000);
    for (int s = 0; s < 4; s++) begin
      tb_stream_cfg c;
      case (s)
        0: c = fixed_gap_cfg(128, 2000, 0, 0, 0);
        1: begin
          c = new();
          c.set_rate(7000, 3, 7, 256);
          c.word[W_REPEAT] = 20;
          c.set_builder(1, 1, 1, 1, 46, 0, 31'h3);
        end
        2: begin
          c = fixed_gap_cfg(64, 100, 5, 0, 2);
          c.word[W_GEN_CTRL][1:0] = 2;
          c.word[W_BURST_LEN] = 4;
          c.word[W_BURST_GAP] = 5000;
        end
        default: c = fixed_gap_cfg(64, 100, 0, 0, 2);
      endcase
      c.word[W_TIME_CTRL][0] = 1;
      c.set_start_time(start + ns_units(333 * s) + 128'(s * 32'h4000_0000));
      if (s == 0) begin
        c.word[W_TIME_CTRL][1] = 1;
        c.set_stop_time(start + ns_units(2136 * 30 / 12.5 + 90));
      end
      if (s == 3) begin
        c.word[W_TIME_CTRL][1] = 1;
        c.set_stop_time(tod_now());  // already passed
      end
      env.program_stream(s, c);
    end
    commit_sched();
    for (int s = 0; s < 3; s++) plan_frames(s, 0, 200, plan);
    expect_more(plan);
    for (int s = 0; s < 4; s++) start_timed(s);

    // an immediate-start key later than the start time's column wins
    begin
      tb_stream_cfg c = fixed_gap_cfg(100, 3000, 6, 32'h40, 3);
      tb_tx_desc more[$];
      longint unsigned start_key;
      c.word[W_TIME_CTRL] = 1;
      c.set_start_time(start + ns_units(50));
      env.program_stream(4, c);
      commit_sched();
      start_key = env.model.tod_column(start, vif.cyc) + 4001;
      plan_frames(4, start_key, 6, more);
      expect_more(more);
      env.regs.set_start_key(start_key);
      env.regs.stream_cmd(4, STREAM_OP_START);
    end
    env.wait_cycles(200);
    env.regs.check_read(REG_STREAM_RUNNING, 32'h17, 32'h17, "STREAM_RUNNING of the parked streams");

    // a commit while parked: stream 1 takes a later start, stream 0 a later stop
    begin
      tb_tx_desc fresh[$];
      tb_stream_cfg c = env.model.cfg[1].copy();
      c.set_start_time(c.start_time() + ns_units(10_000) + 128'h1234_5678);
      env.program_stream(1, c);
      c = env.model.cfg[0].copy();
      c.set_stop_time(start + ns_units(2136 * 50 / 12.5 + 90));
      env.program_stream(0, c);
      commit_sched();
      plan_frames(0, 0, 200, fresh);
      plan_frames(1, 0, 200, fresh);
      env.tx_sb.trim_stream(0);
      replace_stream(1, fresh);
    end
    env.drain(200000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h1F, "STREAM_RUNNING after the stop time");
    print_sched_summary();

    // 256 streams, one start time, on a port clock 20 ppm fast
    env.regs.write(REG_TOD_INC_FRAC, 32'h8F5C_CDF7);
    env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                 env.bus.last_write_resp_cycle + 16, longint'({32'd2, 32'h8F5C_CDF7}), 0);
    env.wait_cycles(20);
    pps_pulse();
    plan = {};
    env.tx_sb.order_swaps = 0;
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = new();
      c.set_rate(longint'(40000 + 200 * s), 0, 0, 64);
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = 32'(s);
      c.word[W_TIME_CTRL] = 1;
      c.set_builder(1, 1, 0, 2, 42, 0, 31'h0);
      env.program_stream(s, c);
    end
    start = tod_now() + ns_units(120_000);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      env.model.cfg[s].set_start_time(start);
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
        env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w),
                       env.model.cfg[s].sched_ext[w]);
    end
    commit_sched();
    for (int s = 0; s < NUM_TX_STREAMS; s++) plan_frames(s, 0, frames, plan);
    expect_more(plan);
    for (int s = 0; s < NUM_TX_STREAMS; s++) start_timed(s);
    tb_report::check(tod_now() + ns_units(2294) < start, "[sched] test setup: start time too near");
    env.drain(200000);
    print_sched_summary();
    tb_report::check(env.tx_sb.order_swaps == 0, "frames of one start time left out of stream order");
    env.check_port_counters();
  endtask

  // Frames of an absolute-time stream from frame j and key index k on
  function void resume_abs(int stream, int unsigned j, longint unsigned k, int count,
                           ref tb_tx_desc plan[$]);
    tb_sched_gen g = env.model.sched_start(stream, 0, vif.cyc, k);
    tb_model::sched_skip_frames(g, j);
    void'(env.model.sched_plan(g, count, plan));
  endfunction

  // A time-of-day STEP with absolute-time frames running; returns the cycle it applied in
  task abs_step(longint signed step_sec, longint unsigned step_ns, output longint unsigned applied);
    env.regs.write(REG_TOD_STEP_SEC, 32'(step_sec));
    env.regs.write(REG_TOD_STEP_NS, 32'(step_ns));
    env.regs.write(REG_TOD_CMD, TOD_CMD_STEP);
    env.tod.pend(tb_tod_model::CMD_STEP, env.bus.last_write_addr_cycle,
                 env.bus.last_write_resp_cycle + TOD_WAIT_CYCLES, step_sec, longint'(step_ns));
    wait_tod_placed();
    applied = env.tod.epochs[$].cycle;
    $display("[sched] STEP %0d s %0d ns applied in cycle %0d", step_sec, step_ns, applied);
  endtask

  // The second plan review's case: a backward step of 1 s with an absolute-time frame released
  // and a fixed-gap stream running, then forward steps of 1 s and 1 ms
  task test_sched_abs_step();
    tb_tx_desc plan[$];
    tb_tx_desc abs_next;
    tb_stream_cfg c;
    bit [31:0] status;
    longint unsigned key;
    longint unsigned applied;
    longint unsigned key_cycle;
    longint unsigned next_k;
    int unsigned abs_sent;
    bit [31:0] skips = 0;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 50);
    env.regs.write(REG_TOD_SET_NS, 0);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 50, 0);
    settle_tod();

    env.program_stream(0, fixed_gap_cfg(64, 600, 0, 0, 2));
    c = new();
    c.set_absolute(256, tod_now() + ns_units(20_000), ns_units(100_000));
    c.set_builder(1, 1, 1, 0, 42, 0, 31'h77);
    c.word[W_FIRST_SEQ] = 32'h100;
    env.program_stream(1, c);
    commit_sched();
    key = env.safe_start_key();
    plan_frames(0, key, 20000, plan);
    plan_frames(1, 0, 2, plan);
    expect_more(plan);
    env.start_stream(0, key);
    start_timed(1);

    // backward 1 s while frame 1 of the absolute-time stream is released
    foreach (env.tx_sb.expected[i])
    if (env.tx_sb.expected[i].stream == 1 && env.tx_sb.expected[i].index == 1)
      abs_next = env.tx_sb.expected[i];
    key_cycle = abs_next.key / WORD_BYTES;
    while (vif.cyc + 300 < key_cycle) env.wait_cycles(1);
    env.regs.write(REG_TOD_STEP_SEC, 32'hFFFF_FFFF);
    env.regs.write(REG_TOD_STEP_NS, 0);
    env.regs.write(REG_TOD_CMD, TOD_CMD_STEP);
    env.tod.pend(tb_tod_model::CMD_STEP, env.bus.last_write_addr_cycle,
                 env.bus.last_write_resp_cycle + TOD_WAIT_CYCLES, -1, 0);
    env.regs.read(REG_STATUS, status);
    if (vif.cyc + 20 < key_cycle)
      tb_report::check(status[STATUS_TOD_WAIT], "STATUS.TOD_WAIT clear while a released frame waits");
    wait_tod_placed();
    applied = env.tod.epochs[$].cycle;
    tb_report::check(env.tx_sb.gated_last_cycle >= key_cycle && applied > env.tx_sb.gated_last_cycle,
                     $sformatf(
                     "[sched] backward step applied in cycle %0d, released frame launched in %0d (key cycle %0d)",
                     applied,
                     env.tx_sb.gated_last_cycle,
                     key_cycle
                     ));
    env.regs.check_read(REG_STATUS, 0, 32'h10, "STATUS.TOD_WAIT after the step");
    plan = {};
    replace_stream(1, plan);  // the next key lies a second ahead
    env.wait_cycles(60000);

    // forward 1 s: the index keyed in the meantime is skipped
    abs_step(1, 0, applied);
    abs_sent = 2;
    next_k = tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied));
    tb_report::check(tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied) + ns_units(4000))
                     == next_k, "[sched] test setup: a key less than 4 us after the step");
    skips = tb_model::skip_count(next_k - abs_sent);
    plan = {};
    resume_abs(1, abs_sent, next_k, 1, plan);
    replace_stream(1, plan);
    wait_gated(3, 200000);
    env.wait_cycles(2000);

    // forward 1 ms: ten indices are skipped
    abs_step(0, 1_000_000, applied);
    abs_sent = 3;
    next_k = tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied));
    tb_report::check(tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied) + ns_units(4000))
                     == next_k, "[sched] test setup: a key less than 4 us after the step");
    skips = tb_model::skip_count(next_k - abs_sent);
    plan = {};
    resume_abs(1, abs_sent, next_k, 1, plan);
    replace_stream(1, plan);
    wait_gated(4, 200000);
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(0);
    env.tx_sb.trim_stream(1);
    env.wait_cycles(500);
    print_sched_summary();
    check_skip_count(1, skips);
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra after the steps");
    env.check_port_counters();
  endtask

  // SHADOW COMMIT IN THE CYCLE OF A LAUNCH
  // Each commit is written so that it acts within a few cycles of a launch of stream 0: the
  // launching frame keeps the old configuration, the next one follows it at the new spacing
  // with the new length mode and the committed length generator
  task test_sched_commit_launch();
    tb_stream_cfg configs[$];
    int switch_at[$];
    tb_stream_cfg c;
    tb_stream_cfg other;
    longint unsigned key;
    int rounds = 6;
    int lengths[MIX_ENTRIES] = '{70, 90, 110, 130, 1500, 3000, 64, 9216};
    int weights[MIX_ENTRIES] = '{3, 0, 1, 7, 2, 2, 1, 1};
    env.loop_on = 0;
    setup_traffic();
    c = fixed_gap_cfg(300, 40000, 0, 32'hFFFF_FFF0, 0);
    c.word[W_LEN_SEED] = 32'hC0FF_EE01;
    env.program_stream(0, c);
    other = new();
    other.set_rate(7000, 0, 0, 128);
    other.set_builder(1, 1, 0, 1, 46, 0, 31'h1);
    env.program_stream(1, other);
    commit_sched();
    configs.push_back(c.copy());
    key = env.safe_start_key();
    begin
      tb_tx_desc plan[$];
      plan_frames(0, key, 400, plan);
      plan_frames(1, key + 1000, 4000, plan);
      expect_more(plan);
    end
    env.start_stream(0, key);
    env.start_stream(1, key + 1000);
    env.wait_cycles(3000);

    for (int round = 0; round < rounds; round++) begin
      tb_tx_desc launching;
      tb_tx_desc plan[$];
      tb_sched_gen g;
      int first_index = -1;
      int delta = 2 * round - 5;
      longint unsigned launch_cycle;
      c = c.copy();
      case (round)
        0: begin
          c.set_lengths(2, 64, 1500, c.word[W_LEN_SEED]);
          c.word[W_GAP] = 30000;
        end
        1: begin
          write_mix(lengths, weights);
          c.word[W_GEN_CTRL][5:4] = 3;
          c.word[W_GAP] = 45000;
          c.word[W_BLD_CTRL][3:2] = 1;
        end
        2: begin
          c.word[W_GEN_CTRL][5:4] = 0;
          c.word[W_LEN_A] = 9216;
          c.word[W_GAP] = 35000;
          c.word[W_BLD_CTRL][1] = 0;
          c.word[W_SIG_OFFSET] = 42;
        end
        3: begin
          c.word[W_GEN_CTRL][1:0] = 2;
          c.word[W_BURST_LEN] = 3;
          c.word[W_BURST_GAP] = 60000;
          c.set_lengths(2, 64, 256, c.word[W_LEN_SEED]);
        end
        4: begin
          c.word[W_GEN_CTRL][1:0] = 1;
          c.word[W_PERIOD_LO] = 50000;
          c.word[W_PERIOD_HI] = 0;
          c.word[W_PERIOD_REM] = 1;
          c.word[W_PERIOD_DEN] = 2;
        end
        default: c = configs[0].copy();
      endcase
      env.program_stream(0, c);

      // the next launch of stream 0, and the commit written to act in its cycle
      foreach (env.tx_sb.expected[i])
      if (env.tx_sb.expected[i].stream == 0 &&
          round_up8(env.tx_sb.expected[i].key) / WORD_BYTES > vif.cyc + 16) begin
        launching = env.tx_sb.expected[i];
        break;
      end
      launch_cycle = round_up8(launching.key) / WORD_BYTES;
      while (vif.cyc + 2 < launch_cycle + longint'(delta)) env.wait_cycles(1);
      env.regs.write(REG_CMD, CMD_STREAM_COMMIT, RESP_OKAY, 1);
      $display("[commit] round %0d: commit accepted in cycle %0d, stream 0 frame %0d keyed for cycle %0d",
               round, env.bus.last_write_addr_cycle, launching.index, launch_cycle);
      env.regs.wait_commit_idle();
      env.model.mix_len = mix_shadow_len;
      env.model.mix_weight = mix_shadow_weight;

      // plan of stream 0 again with the switch after the launching frame
      configs.push_back(c.copy());
      switch_at.push_back(launching.index + 1);
      g = env.model.sched_start(0, key, vif.cyc);
      g.cfg = configs[0].copy();
      g.first_seq = g.cfg.word[W_FIRST_SEQ];
      g.lfsr = g.cfg.len_seed();
      g.raw_len = g.cfg.len_a();
      for (int part = 0; part <= switch_at.size(); part++) begin
        int limit = (part < switch_at.size()) ? switch_at[part] : 400;
        if (part > 0) env.model.sched_recommit(g, configs[part]);
        while (g.j < limit) begin
          tb_tx_desc d = env.model.sched_next(g);
          if (d == null) break;
          plan.push_back(d);
        end
      end
      foreach (env.tx_sb.expected[i])
      if (env.tx_sb.expected[i].stream == 0 && (first_index < 0 ||
                                                  int'(env.tx_sb.expected[i].index) < first_index))
        first_index = env.tx_sb.expected[i].index;
      begin
        tb_tx_desc fresh[$];
        foreach (plan[i]) if (int'(plan[i].index) >= first_index) fresh.push_back(plan[i]);
        replace_stream(0, fresh);
      end
      env.wait_cycles(6000);
    end
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(0);
    env.tx_sb.trim_stream(1);
    env.wait_cycles(500);
    print_sched_summary();
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra after the commits");
    env.check_port_counters();
  endtask

  // LAUNCH ACCURACY OVER ABSOLUTE-TIME FRAMES
  // Start times a million periods back, so every key is START + k * period with k past 10^6,
  // then again on a port clock 20 ppm fast, and 10^12 periods back, where the skip count saturates:
  // every frame starts at the first column at or after its key, less than one column late
  task test_sched_abs_accuracy();
    int n_streams = 8;
    int frames = 25;
    longint unsigned jump[3] = '{1_000_000, 3_000_017, 1_000_000_000_037};
    if ($test$plusargs("EDGES")) begin
      test_sched_abs_edges();
      return;
    end
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 1000);
    env.regs.write(REG_TOD_SET_NS, 0);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 1000, 0);
    settle_tod();
    for (int phase = 0; phase < 3; phase++) begin
      tb_tx_desc plan[$];
      bit [127:0] base;
      longint unsigned first;
      longint unsigned last;
      // 10^12 periods back needs a time of day past 10^7 s
      if (phase == 2) begin
        env.regs.write(REG_TOD_SET_SEC, 20_000_000);
        env.regs.write(REG_TOD_SET_NS, 0);
        tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 20_000_000, 0);
        settle_tod();
      end
      if (phase == 1) begin
        env.regs.write(REG_TOD_INC_FRAC, 32'h8F5C_CDF7);
        env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                     env.bus.last_write_resp_cycle + 16, longint'({32'd2, 32'h8F5C_CDF7}), 0);
        env.wait_cycles(20);
        pps_pulse();
      end
      for (int s = 0; s < n_streams; s++) begin
        tb_stream_cfg c = new();
        bit [127:0] period = ns_units(10_000 + 61 * s) | 128'(32'h9E37_79B9 * (s + 1));
        c.set_absolute(64 + 64 * s, 0, period);
        c.word[W_REPEAT] = frames;
        c.word[W_FIRST_SEQ] = 32'(s * 100000);
        c.set_builder(1, 1, s % 2, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 1));
        env.program_stream(s, c);
      end
      commit_sched();

      // start times written last, so that the commands follow them closely
      base = tod_now() + ns_units(ABS_START_SKIP_NS + 8_000);
      for (int s = 0; s < n_streams; s++) begin
        tb_stream_cfg c = env.model.cfg[s];
        c.set_start_time(base + ns_units(13 * s) + 128'(s * 32'h2000_0000) -
                         128'(jump[phase]) * c.abs_period());
        for (int w = X_START_SEC; w <= X_START_FRAC; w++)
          env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
      end
      commit_sched();
      first = vif.cyc;
      for (int s = 0; s < n_streams; s++) start_timed(s);
      last = env.bus.last_write_resp_cycle + 16 + ABS_START_LOAD_CYCLES;
      tb_report::check(env.tod.at(last) + ns_units(ABS_START_SKIP_NS) < base,
                       "[sched] test setup: start commands too late for the first key");
      for (int s = 0; s < n_streams; s++) begin
        longint unsigned k = tb_model::abs_index_at(env.model.cfg[s], env.tod.at(first) +
                                                    ns_units(ABS_START_SKIP_NS));
        tb_report::check(k == jump[phase], $sformatf("[sched] test setup: stream %0d skips %0d", s, k));
        env.model.abs_skips[s] = tb_model::skip_count(k);
        resume_abs(s, 0, k, frames, plan);
      end
      expect_more(plan);
      drain_tx(400000);
      for (int s = 0; s < n_streams; s++) check_skip_count(s, env.model.abs_skips[s]);
    end
    print_sched_summary();
    $display("[sched] launch accuracy over %0d absolute-time frames: largest error %0.4f ns",
             env.tx_sb.gated_free, real'(env.tx_sb.gated_max_error) / 4294967296.0);
    tb_report::check(env.tx_sb.gated_free > n_streams * frames, "too few free-port launches");
    env.check_port_counters();
  endtask

  // ALL MODES MIXED
  // 256 streams in the four modes with fixed, stepped, random and weighted lengths, timed starts
  // and stops, looped back through the analyzers; frames go to pcap for the dissection
  task test_sched_mixed();
    tb_tx_desc plan[$];
    longint unsigned base;
    bit [127:0] tod_base;
    int frames = 4;
    int lengths[MIX_ENTRIES] = '{64, 128, 256, 512, 888, 1024, 1280, 1518};
    int weights[MIX_ENTRIES] = '{4, 1, 1, 2, 1, 1, 1, 6};
    bit schedule_time_only = $test$plusargs("SCHEDULE_TIME_ONLY");  // modes 0 to 2
    setup_traffic(0, 0);
    env.channel.delay_columns = 1300;
    env.channel.check_exact = 1;
    env.tx_sb.open_pcap({env.out_dir, "/sched_mixed.pcap"}, {env.out_dir, "/sched_mixed.list"});
    write_mix(lengths, weights);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = new();
      int mode = schedule_time_only ? s % 3 : s % 4;
      int length_mode = (s / 4) % 4;
      int slot = (s / 16) % 4;
      // the VLAN template is 46 bytes: a signature from the end of a 64-byte frame would cover
      // its UDP ports, so random and weighted lengths take another template
      if (slot == 1 && length_mode >= 2) slot = 2;
      c.set_fixed_gap((slot == 0) ? 128 : (slot == 1) ? 256 : (slot == 2) ? 64 : 1518, 0);
      c.word[W_GEN_CTRL][1:0] = 2'(mode);
      c.word[W_GEN_CTRL][5:4] = 2'(length_mode);
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = $urandom;
      c.word[W_LEN_SEED] = $urandom;
      case (mode)
        0: c.word[W_GAP] = 480000 + $urandom_range(0, 40000);
        1: begin
          c.word[W_PERIOD_LO] = 500000 + $urandom_range(0, 40000);
          c.word[W_PERIOD_REM] = $urandom_range(0, 998);
          c.word[W_PERIOD_DEN] = 999;
        end
        2: begin
          c.word[W_GAP] = $urandom_range(0, 3000);
          c.word[W_BURST_LEN] = 2;
          c.word[W_BURST_GAP] = 1000000 + $urandom_range(0, 40000);
          c.word[W_REPEAT] = frames / 2;
        end
        default: ;
      endcase
      if (length_mode == 1) begin
        c.word[W_LEN_B] = 1518;
        c.word[W_LEN_STEP] = $urandom_range(1, 700);
      end
      if (length_mode == 2) begin
        c.word[W_LEN_A] = 64;
        c.word[W_LEN_B] = (s % 64 == 10) ? 9216 : 1518;
      end
      c.set_builder(1, 1, (s / 8) % 2, slot, (slot == 1) ? 46 : 42, 0, 31'($urandom));
      if (s % 64 == 13) c.word[W_BLD_CTRL][4] = 1;
      if (mode == 3) begin
        bit [127:0] period = ns_units(40_000 + $urandom_range(0, 3000)) | 128'($urandom);
        c.sched_ext_on = 1;
        c.sched_ext[X_ABS_PERIOD_SEC] = 0;
        c.sched_ext[X_ABS_PERIOD_NS] = 32'(period >> 32);
        c.sched_ext[X_ABS_PERIOD_FRAC] = period[31:0];
      end else if ((s % 16) inside {4, 5, 6}) c.word[W_TIME_CTRL][0] = 1;
      if (s % 32 == 9) c.word[W_TIME_CTRL][1] = 1;
      if (c.word[W_TIME_CTRL] != 0) c.sched_ext_on = 1;
      env.program_stream(s, c);
    end
    commit_sched();

    // start and stop times once the table is written, so that every start lies ahead
    tod_base = tod_now() + ns_units(100_000);
    base = env.now_stime() + longint'(100_000 * 12.5);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      longint unsigned offset = longint'($urandom_range(0, 200000));
      if (!c.sched_ext_on) continue;
      c.set_start_time(tod_base + ns_units(offset / 12.5) + 128'($urandom));
      if (c.stop_at()) c.set_stop_time(tod_base + ns_units(offset / 12.5 + 60_000));
      for (int w = X_START_SEC; w <= X_STOP_NS; w++)
        env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
    end
    commit_sched();
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      longint unsigned key = base + longint'($urandom_range(0, 200000));
      if (c.mode() == 3 || c.start_at()) begin
        plan_frames(s, 0, frames, plan);
        start_timed(s);
      end else begin
        plan_frames(s, key, frames, plan);
        env.start_stream(s, key);
      end
    end
    tb_report::check(env.now_stime() + START_LEAD_BYTES < base,
                     "[sched] test setup: start commands too late for the first keys");
    expect_more(plan);
    env.drain(600000);
    env.tx_sb.close_pcap();
    print_sched_summary();
    tb_report::check(env.channel.exact_mismatches == 0,
                     "channel did not reproduce the transmit words");
    for (int s = 0; s < NUM_TX_STREAMS; s += 3) env.check_stream_results(s, 0);
    env.check_port_counters();
  endtask

  // A timed start while a slew of -1000 ppm runs across the sweep visit and the launch: frame 0
  // still starts at the first column at or after its start time, never earlier. The later
  // frames follow key_0, which at this slew may miss the column of START by whole columns. Then
  // a slew of +50 ppm, under which every column is exact.
  task test_sched_timed_slew();
    tb_tx_desc plan[$];
    bit [127:0] start;
    env.loop_on = 0;
    setup_traffic();
    start = tod_now() + ns_units(150_000);
    for (int s = 0; s < 2; s++) begin
      tb_stream_cfg c = fixed_gap_cfg(64 + 64 * s, 2000, 10, 32'(s), 2);
      c.word[W_TIME_CTRL] = 1;
      c.set_start_time(start + ns_units(1000 * s) + 128'(s * 32'h6000_0000));
      env.program_stream(s, c);
    end
    commit_sched();
    env.regs.write(REG_TOD_SLEW_FRAC, -32'sd10_995_116);
    env.regs.write(REG_TOD_SLEW_CYCLES, 150_000);
    tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, -64'sd10_995_116, 150_000);
    env.wait_cycles(20);
    pps_pulse();
    for (int s = 0; s < 2; s++) plan_frames(s, 0, 10, plan);
    expect_more(plan);
    for (int s = 0; s < 2; s++) env.tx_sb.column_float[s] = 1;
    for (int s = 0; s < 2; s++) start_timed(s);
    drain_tx(200000);

    // a slew of +50 ppm, inside the prediction's envelope, is taken into the prediction: frame 0
    // and the frames after it start on the exact columns
    plan = {};
    start = tod_now() + ns_units(60_000);
    for (int s = 2; s < 4; s++) begin
      tb_stream_cfg c = fixed_gap_cfg(64 + 64 * s, 2000, 10, 32'(s), 2);
      c.word[W_TIME_CTRL] = 1;
      c.set_start_time(start + ns_units(1000 * s) + 128'(s * 32'h3000_0000));
      env.program_stream(s, c);
    end
    commit_sched();
    env.regs.write(REG_TOD_SLEW_FRAC, 32'sd549_756);
    env.regs.write(REG_TOD_SLEW_CYCLES, 80_000);
    tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, 64'sd549_756, 80_000);
    env.wait_cycles(20);
    pps_pulse();
    for (int s = 2; s < 4; s++) plan_frames(s, 0, 10, plan);
    expect_more(plan);
    for (int s = 2; s < 4; s++) start_timed(s);
    drain_tx(200000);
    print_sched_summary();
    tb_report::check(env.tx_sb.gated_launches == 4, "frame 0 of a timed start was not checked");
    env.check_port_counters();
  endtask

  // Commits at the edges of a run: REPEAT lowered below the frames (bursts) already released
  // makes the stream idle at once, a commit of another stream just before a timed frame 0 is
  // released leaves its first key where it was; then a transmit reset of a parked stream
  task test_sched_commit_edges();
    tb_tx_desc plan[$];
    tb_stream_cfg c;
    bit [127:0] start;
    longint unsigned key;
    env.loop_on = 0;
    setup_traffic();
    c = fixed_gap_cfg(64, 3000, 100, 0, 2);
    env.program_stream(0, c);
    c = fixed_gap_cfg(64, 200, 0, 32'h1000, 2);
    c.word[W_GEN_CTRL][1:0] = 2;
    c.word[W_BURST_LEN] = 10;
    c.word[W_BURST_GAP] = 6000;
    c.word[W_REPEAT] = 20;
    env.program_stream(1, c);
    commit_sched();
    key = env.safe_start_key();
    plan_frames(0, key, 100, plan);
    plan_frames(1, key + 100, 200, plan);
    expect_more(plan);
    env.start_stream(0, key);
    env.start_stream(1, key + 100);
    while (env.tx_sb.matched < 50) env.wait_cycles(10);
    c = env.model.cfg[0].copy();
    c.word[W_REPEAT] = 10;
    env.program_stream(0, c);
    c = env.model.cfg[1].copy();
    c.word[W_REPEAT] = 2;
    env.program_stream(1, c);
    commit_sched();
    env.tx_sb.stop_stream(0);
    env.tx_sb.stop_stream(1);
    env.wait_cycles(2000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h3, "STREAM_RUNNING after REPEAT was lowered");
    env.tx_sb.trim_stream(0);
    env.tx_sb.trim_stream(1);
    env.wait_cycles(3000);
    tb_report::check(env.tx_sb.unexpected == 0, "frames after REPEAT was lowered below the count");

    // a commit of stream 5 alone 2,100 ns before the start time of stream 3
    plan = {};
    c = fixed_gap_cfg(128, 1000, 5, 32'h300, 0);
    c.word[W_TIME_CTRL] = 1;
    start = tod_now() + ns_units(60_000);
    c.set_start_time(start);
    env.program_stream(3, c);
    env.program_stream(5, fixed_gap_cfg(64, 100, 1, 0, 2));
    commit_sched();
    plan_frames(3, 0, 5, plan);
    expect_more(plan);
    start_timed(3);
    while (tod_now() + ns_units(2100) < start) env.wait_cycles(1);
    env.regs.write(STREAM_TABLE_BASE + 20'(5 * STREAM_STRIDE + 4 * W_GAP), 200);
    env.model.cfg[5].word[W_GAP] = 200;
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
    env.drain(50000);

    // a transmit-path reset makes a parked stream idle: nothing leaves at its start time
    c = fixed_gap_cfg(64, 500, 3, 0, 2);
    c.word[W_TIME_CTRL] = 1;
    start = tod_now() + ns_units(40_000);
    c.set_start_time(start);
    env.program_stream(6, c);
    commit_sched();
    start_timed(6);
    env.regs.check_read(REG_STREAM_RUNNING, 32'h40, 32'h40, "STREAM_RUNNING of the parked stream");
    env.regs.write(REG_CTRL, 1);
    env.regs.write(REG_CTRL, 0);
    env.tx_sb.reset_port();
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h40, "STREAM_RUNNING after the transmit reset");
    while (tod_now() < start + ns_units(5000)) env.wait_cycles(100);
    tb_report::check(env.tx_sb.unexpected == 0, "a parked stream sent frames after a transmit reset");
    print_sched_summary();
    env.check_port_counters();
  endtask
