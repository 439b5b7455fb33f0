  // ABSOLUTE-TIME HELPERS
  // Key index that a start written now skips to, the same at the first and the last cycle in
  // which the command can act
  task start_abs_counted(int stream, longint unsigned first_cycle, output longint unsigned k);
    longint unsigned last;
    longint unsigned k_last;
    start_timed(stream);
    last = env.bus.last_write_resp_cycle + 16 + ABS_START_LOAD_CYCLES;
    k = tb_model::abs_index_at(env.model.cfg[stream], env.tod.at(first_cycle) +
                               ns_units(ABS_START_SKIP_NS));
    k_last = tb_model::abs_index_at(env.model.cfg[stream], env.tod.at(last) +
                                    ns_units(ABS_START_SKIP_NS));
    tb_report::check(k == k_last, $sformatf(
                     "[sched] test setup: stream %0d skips %0d or %0d", stream, k, k_last));
    env.model.abs_skips[stream] = tb_model::skip_count(k);
  endtask

  // Released frame of a stream with the given frame number, or null
  function tb_tx_desc expected_frame(int stream, int unsigned index);
    foreach (env.tx_sb.expected[i])
    if (env.tx_sb.expected[i].stream == stream && env.tx_sb.expected[i].index == index)
      return env.tx_sb.expected[i];
    return null;
  endfunction

  // A SET or STEP written while absolute-time frames run: pended over the whole wait bound,
  // TOD_WAIT read at once, and the cycle it applied in once a stamp has placed it
  task abs_tod_write(tb_tod_model::command_e kind, longint signed a, longint signed b,
                     output bit wait_seen, output longint unsigned applied,
                     output longint unsigned response, input bit overwrite = 0,
                     input int bound = TOD_WAIT_CYCLES);
    bit [31:0] status;
    if (kind == tb_tod_model::CMD_SET) begin
      env.regs.write(REG_TOD_SET_SEC, 32'(a));
      env.regs.write(REG_TOD_SET_NS, 32'(b));
    end else begin
      env.regs.write(REG_TOD_STEP_SEC, 32'(a));
      env.regs.write(REG_TOD_STEP_NS, 32'(b));
    end
    env.regs.write(REG_TOD_CMD, (kind == tb_tod_model::CMD_SET) ? TOD_CMD_SET : TOD_CMD_STEP);
    response = env.bus.last_write_resp_cycle;
    env.tod.pend(kind, env.bus.last_write_addr_cycle, response + bound, a, b);
    env.regs.read(REG_STATUS, status, RESP_OKAY, 1);
    wait_seen = status[STATUS_TOD_WAIT];
    // a waiting command keeps the values of its write
    if (overwrite) begin
      env.regs.write(REG_TOD_SET_SEC, 32'd1);
      env.regs.write(REG_TOD_SET_NS, 32'd2);
      env.regs.write(REG_TOD_STEP_SEC, 32'd3);
      env.regs.write(REG_TOD_STEP_NS, 32'd4);
    end
    wait_tod_placed();
    applied = env.tod.epochs[$].cycle;
    $display("[sched] %s %0d %0d written (response in cycle %0d), applied in cycle %0d",
             kind.name(), a, b, response, applied);
    tb_report::check(applied <= response + bound, $sformatf(
                     "[sched] %s applied %0d cycles after its response, bound %0d",
                     kind.name(), applied - response, bound));
    env.regs.check_read(REG_STATUS, 0, 32'h10, "STATUS.TOD_WAIT once the command applied");
  endtask

  // ABSOLUTE-TIME PERIODS BEYOND THE SCHEDULE-TIME RANGE
  // Periods of 4 h and of 2^48 bytes plus 5 us at the nominal rate put frame 1 past half
  // the schedule-time range, or right behind frame 0 modulo 2^48: frame 0 launches, frame 1
  // never does, and the fixed-gap stream beside them keeps every start
  task test_sched_abs_long_period();
    tb_tx_desc plan[$];
    bit [127:0] start;
    bit [127:0] periods[2];
    longint unsigned key;
    longint unsigned first;
    longint unsigned k[2];
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 50_000);
    env.regs.write(REG_TOD_SET_NS, 7);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 50_000, 7);
    settle_tod();

    periods[0] = tod_units(4 * 3600, 0);
    periods[1] = tod_units(22_517, 998_141_852, 32'h8000_0000);
    env.program_stream(0, fixed_gap_cfg(64, 300, 4000, 0, 2));
    start = tod_now() + ns_units(40_000);
    for (int s = 0; s < 2; s++) begin
      tb_stream_cfg c = new();
      c.set_absolute(128 + 64 * s, start + ns_units(3000 * s) - 128'(2 - s) * periods[s],
                     periods[s]);
      c.word[W_FIRST_SEQ] = 32'(100 * s);
      c.set_builder(1, 1, s, 0, 42, 0, 31'(s + 3));
      env.program_stream(s + 1, c);
    end
    commit_sched();
    key = env.safe_start_key();
    plan_frames(0, key, 4000, plan);
    first = vif.cyc;
    for (int s = 0; s < 2; s++) start_abs_counted(s + 1, first, k[s]);
    tb_report::check(k[0] == 2 && k[1] == 1, "[sched] test setup: skips other than 2 and 1");
    for (int s = 0; s < 2; s++) resume_abs(s + 1, 0, k[s], 1, plan);
    expect_more(plan);
    env.start_stream(0, key);
    drain_tx(200000);
    env.wait_cycles(5000);
    tb_report::check(env.tx_sb.gated_launches == 2, $sformatf(
                     "[sched] %0d absolute-time launches, expected 2", env.tx_sb.gated_launches));
    env.regs.check_read(REG_STREAM_RUNNING, 32'h6, 32'h7, "STREAM_RUNNING with frame 1 hours ahead");
    for (int s = 1; s <= 2; s++) check_skip_count(s, env.model.abs_skips[s]);

    // a stop removes the far frames
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.regs.stream_cmd(2, STREAM_OP_STOP);
    env.wait_cycles(2000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h7, "STREAM_RUNNING after the stops");
    print_sched_summary();
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask

  // TIME-OF-DAY SET WITH ABSOLUTE-TIME FRAMES RUNNING
  // A SET 1 s back while frame 1 is released waits for its launch, then a SET forward by about
  // 2 ms skips the indices keyed before the new time, beside a fixed-gap stream that never waits.
  // A STEP back 600 ns with the next frame placed but not released acts within 16 cycles.
  task test_sched_abs_set();
    tb_tx_desc plan[$];
    tb_tx_desc released;
    tb_stream_cfg c;
    bit [127:0] start;
    bit [127:0] period;
    bit [127:0] target;
    bit [95:0] target_ns;
    bit wait_seen;
    longint unsigned key;
    longint unsigned applied;
    longint unsigned response;
    longint unsigned key_cycle;
    longint unsigned next_k;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 200);
    env.regs.write(REG_TOD_SET_NS, 999_000_000);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 200, 999_000_000);
    settle_tod();

    env.program_stream(0, fixed_gap_cfg(64, 600, 0, 0, 2));
    c = new();
    start = tod_now() + ns_units(20_000);
    period = ns_units(100_000) | 128'h0000_0003;
    c.set_absolute(300, start, period);
    c.set_builder(1, 1, 1, 0, 42, 0, 31'h55);
    c.word[W_FIRST_SEQ] = 32'hFFFF_FFFE;
    env.program_stream(1, c);
    commit_sched();
    key = env.safe_start_key();
    plan_frames(0, key, 20000, plan);
    plan_frames(1, 0, 2, plan);
    expect_more(plan);
    env.start_stream(0, key);
    start_timed(1);

    // back by 1 s (across the seconds boundary) with frame 1 released
    released = expected_frame(1, 1);
    if (released == null) begin
      tb_report::error("[sched] frame 1 of stream 1 is not pending, the test stops");
      return;
    end
    key_cycle = released.key / WORD_BYTES;
    while (vif.cyc + 250 < key_cycle) env.wait_cycles(1);
    target = env.tod.at(vif.cyc) - ns_units(NS_PER_SEC);
    target_ns = 96'(target >> 32);
    abs_tod_write(tb_tod_model::CMD_SET, longint'(target_ns / NS_PER_SEC),
                  longint'(target_ns % NS_PER_SEC), wait_seen, applied, response);
    tb_report::check(wait_seen, "STATUS.TOD_WAIT clear while a released frame waits");
    tb_report::check(env.tx_sb.gated_last_cycle >= key_cycle && applied > env.tx_sb.gated_last_cycle,
                     $sformatf(
                     "[sched] backward SET applied in cycle %0d, released frame launched in %0d (key cycle %0d)",
                     applied,
                     env.tx_sb.gated_last_cycle,
                     key_cycle
                     ));
    plan = {};
    replace_stream(1, plan);  // index 2 is now a second ahead
    env.wait_cycles(30000);
    tb_report::check(env.tx_sb.gated_launches == 2, "an absolute-time frame after the backward SET");

    // forward to 2.05 ms after START: indices 2 to 20 are skipped, index 21 is the next frame
    target = start + ns_units(2_050_000);
    target_ns = 96'(target >> 32);
    abs_tod_write(tb_tod_model::CMD_SET, longint'(target_ns / NS_PER_SEC),
                  longint'(target_ns % NS_PER_SEC), wait_seen, applied, response);
    next_k = tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied));
    tb_report::check(next_k == 21, $sformatf("[sched] test setup: forward SET to index %0d", next_k));
    plan = {};
    resume_abs(1, 2, next_k, 3, plan);
    replace_stream(1, plan);
    wait_gated(4, 200000);

    // back 600 ns with frame 4 placed but not released: it is removed and goes out on the new
    // base, and the fixed-gap frames keyed before it are not held behind it
    released = expected_frame(1, 4);
    if (released == null) begin
      tb_report::error("[sched] frame 4 of stream 1 is not pending, the test stops");
      return;
    end
    key_cycle = released.key / WORD_BYTES;
    while (vif.cyc + 1370 < key_cycle) env.wait_cycles(1);
    abs_tod_write(tb_tod_model::CMD_STEP, -1, 999_999_400, wait_seen, applied, response, 0, 16);
    tb_report::check(env.tx_sb.gated_launches == 4 && response + 16 + 800 < key_cycle, $sformatf(
                     "[sched] STEP applied in cycle %0d, frame 4 keyed for cycle %0d", applied,
                     key_cycle));
    plan = {};
    resume_abs(1, 4, next_k + 2, 1, plan);
    replace_stream(1, plan);
    wait_gated(5, 20000);
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.tx_sb.stop_stream(0);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(0);
    env.tx_sb.trim_stream(1);
    env.wait_cycles(500);
    print_sched_summary();
    check_skip_count(1, tb_model::skip_count(next_k - 2));
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra after the SETs");
    env.check_port_counters();
  endtask

  // COMMITS AND STOP TIMES IN MODE 3
  // A commit right after a launch changes ABS_PERIOD and START of a running stream started with
  // START_AT: its next key is the last one plus the new period. The same commit gives a stream
  // with no key yet a START in the past, skipped again at the reload, and shortens the period of
  // a third, whose keys passed before the reload are skipped. Stop times just after a key and
  // exactly on one end two streams, and stop times already passed at a start send nothing.
  task test_sched_abs_commit();
    tb_tx_desc plan[$];
    tb_tx_desc fresh[$];
    tb_stream_cfg c;
    tb_sched_gen g0;
    tb_sched_gen g4;
    tb_sched_gen g5;
    bit [127:0] start;
    bit [127:0] period[6];
    longint unsigned more;
    longint unsigned key;
    longint unsigned first;
    longint unsigned k;
    int unsigned launched;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 3);
    env.regs.write(REG_TOD_SET_NS, 999_990_000);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 3, 999_990_000);
    settle_tod();

    start = tod_now() + ns_units(30_000);
    start[31:0] = 0;
    period[0] = ns_units(20_000) | 128'h1357_9BDF;
    period[1] = ns_units(15_000);
    period[2] = ns_units(9_999) | 128'hC000_0000;
    period[4] = ns_units(20_000);
    period[5] = ns_units(200_000);
    for (int s = 0; s < 6; s++) begin
      if (s == 3) continue;
      c = new();
      c.set_absolute(96 + 100 * s, start + ns_units(1000 * s) + 128'((s % 2) * 32'h4000_0000),
                     period[s]);
      c.word[W_FIRST_SEQ] = 32'(s * 1000);
      c.set_builder(1, 1, s % 2, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 11));
      case (s)
        0: begin
          c.word[W_TIME_CTRL] = 1;  // START_AT has no effect in mode 3
          c.word[W_REPEAT] = 8;
          c.set_lengths(2, 64, 1518, 32'h2468_ACE0);
        end
        1: begin
          c.word[W_TIME_CTRL] = 2;
          c.set_stop_time(c.start_time() + 128'(10) * period[1] + ns_units(1));
        end
        2: begin
          c.word[W_TIME_CTRL] = 3;
          c.set_stop_time(c.start_time() + 128'(4) * period[2]);
        end
        4: begin
          c.set_start_time(start + ns_units(400_000));
          c.word[W_REPEAT] = 3;
        end
        default: begin
          c.set_start_time(start + ns_units(7_000));
          c.word[W_REPEAT] = 4;
        end
      endcase
      env.program_stream(s, c);
    end
    env.program_stream(3, fixed_gap_cfg(64, 2000, 900, 32'h3000, 2));
    commit_sched();
    tb_report::check(env.model.cfg[2].stop_time() == env.model.cfg[2].start_time() +
                     128'(4) * period[2], "[sched] test setup: stop of stream 2 not on key 4");
    key = env.safe_start_key();
    plan_frames(3, key, 900, plan);
    for (int s = 0; s < 6; s++) if (s != 3) plan_frames(s, 0, 20, plan);
    expect_more(plan);
    env.start_stream(3, key);
    for (int s = 0; s < 6; s++) if (s != 3) start_timed(s);

    // new period and START for stream 0, a START in the past for stream 4, both in the shadow
    g0 = env.model.sched_start(0, 0, vif.cyc);
    g4 = env.model.sched_start(4, 0, vif.cyc);
    g5 = env.model.sched_start(5, 0, vif.cyc);
    c = env.model.cfg[0].copy();
    c.set_absolute(c.len_a(), start - ns_units(5_000_000), ns_units(7_000) | 128'h8000_0001);
    c.word[W_TIME_CTRL] = 1;
    c.word[W_REPEAT] = 8;
    c.set_lengths(2, 64, 1518, 32'h2468_ACE0);
    env.program_stream(0, c);
    c = env.model.cfg[4].copy();
    c.set_start_time(start + ns_units(12_000));  // keys 12, 32 and 52 us after start have passed
    env.program_stream(4, c);
    c = env.model.cfg[5].copy();
    c.set_absolute(c.len_a(), c.start_time(), ns_units(10_000));  // keys 17 to 57 us have passed
    c.word[W_REPEAT] = 4;
    env.program_stream(5, c);

    // the commit right after the launch of frame 3 of stream 0
    launched = 0;
    while (launched < 4) begin
      tb_tx_desc next = expected_frame(0, launched);
      if (next == null) launched++;
      else env.wait_cycles(1);
    end
    commit_sched();
    first = env.bus.last_write_addr_cycle;
    tb_report::check(expected_frame(0, 3) == null && env.tod.at(first) + ns_units(4_000) <
                     start + 128'(3) * period[0] + env.model.cfg[0].abs_period(),
                     "[sched] test setup: commit not between frames 3 and 4 of stream 0");
    while (g0.j < 4) void'(env.model.sched_next(g0));
    env.model.sched_recommit(g0, env.model.cfg[0]);
    tb_report::check(tb_model::abs_reload(g0, env.tod.at(env.bus.last_write_resp_cycle + 16 + 256)) == 0,
                     "[sched] test setup: stream 0 skips at the reload");
    void'(env.model.sched_plan(g0, 20, fresh));
    replace_stream(0, fresh);
    fresh = {};

    // the shorter period of stream 5 skips the keys passed before the reload, with no burst
    void'(env.model.sched_next(g5));
    env.model.sched_recommit(g5, env.model.cfg[5]);
    k = tb_model::abs_reload(g5, env.tod.at(first));
    more = tb_model::abs_reload(g5, env.tod.at(env.bus.last_write_resp_cycle + 16 + 256));
    tb_report::check(k == 5 && more == 0, $sformatf(
                     "[sched] test setup: stream 5 skips %0d and %0d more", k, more));
    env.model.abs_skips[5] = tb_model::skip_count(k);
    void'(env.model.sched_plan(g5, 20, fresh));
    replace_stream(5, fresh);
    fresh = {};
    env.model.sched_recommit(g4, env.model.cfg[4]);
    k = tb_model::abs_reload(g4, env.tod.at(first));
    more = tb_model::abs_reload(g4, env.tod.at(env.bus.last_write_resp_cycle + 16 +
                                               ABS_START_LOAD_CYCLES));
    tb_report::check(k == 3 && more == 0, $sformatf(
                     "[sched] test setup: stream 4 skips %0d and %0d more", k, more));
    env.model.abs_skips[4] = tb_model::skip_count(k);
    void'(env.model.sched_plan(g4, 20, fresh));
    replace_stream(4, fresh);

    drain_tx(300000);
    print_sched_summary();
    for (int s = 0; s < 6; s++) if (s != 3) check_skip_count(s, env.model.abs_skips[s]);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h3F, "STREAM_RUNNING after the stops and repeats");

    // stop times before a start: START after STOP counts nothing, START before a passed STOP
    // counts every index before the limit, and neither stream sends a frame
    start = tod_now();
    for (int s = 6; s < 8; s++) begin
      c = new();
      c.set_absolute(128, start - ns_units((s == 6) ? 50_000 : 95_000), ns_units(10_000));
      c.word[W_TIME_CTRL] = 2;
      c.set_stop_time(c.start_time() + ns_units((s == 6) ? 0 : 35_000) - ns_units((s == 6) ? 1 : 0));
      c.set_builder(1, 1, 0, 0, 42, 0, 31'h6);
      env.program_stream(s, c);
    end
    commit_sched();
    first = vif.cyc;
    start_timed(6);
    env.model.abs_skips[6] = 0;
    start_abs_counted(7, first, k);
    tb_report::check(k >= 10, $sformatf("[sched] test setup: stream 7 skips only %0d", k));
    env.wait_cycles(20000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'hC0, "STREAM_RUNNING of streams stopped before START");
    for (int s = 6; s < 8; s++) check_skip_count(s, env.model.abs_skips[s]);
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask

  // TIME-OF-DAY COMMANDS BEFORE A TIMED START
  // Frame 0 is placed at most 4,096 ns before START and gated on the time of day. A STEP or SET
  // written 1.5 us before START waits until frame 0 has launched on the old time base. One
  // written 8 us before START acts at once, and frame 0 is placed on the new base: on START 100 us
  // later after a step back, or at once after a step forward past START. A commit that moves
  // START leaves a placed frame 0 as it was, and a STEP takes the stop key again.
  task test_sched_timed_tod();
    tb_tx_desc plan[$];
    tb_stream_cfg c;
    bit [127:0] start;
    bit [127:0] target;
    bit [95:0] target_ns;
    bit wait_seen;
    longint unsigned key;
    longint unsigned applied;
    longint unsigned response;
    longint unsigned launch_cycle;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 10);
    env.regs.write(REG_TOD_SET_NS, 0);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 10, 0);
    settle_tod();
    env.program_stream(5, fixed_gap_cfg(64, 1500, 0, 32'h5000, 2));
    for (int s = 0; s < 4; s++) begin
      c = fixed_gap_cfg(64 + 32 * s, 3000, 4, 32'(s << 8), s % 4);
      c.word[W_TIME_CTRL] = 1;
      env.program_stream(s, c);
    end
    commit_sched();
    key = env.safe_start_key();
    plan_frames(5, key, 6000, plan);
    expect_more(plan);
    env.start_stream(5, key);

    // placed frame 0, then STEP back 1 ms or SET forward 1 ms
    for (int s = 0; s < 2; s++) begin
      tb_tx_desc frame0;
      plan = {};
      start = tod_now() + ns_units(40_000) + 128'(32'h5000_0000 * (s + 1));
      env.model.cfg[s].set_start_time(start);
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
        env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), env.model.cfg[s].sched_ext[w]);
      commit_sched();
      plan_frames(s, 0, 4, plan);
      expect_more(plan);
      frame0 = plan[0];
      start_timed(s);
      while (tod_now() + ns_units(1500) < start) env.wait_cycles(1);
      launch_cycle = round_up8(frame0.key) / WORD_BYTES;
      if (s == 0) begin
        abs_tod_write(tb_tod_model::CMD_STEP, -1, 999_000_000, wait_seen, applied, response);
      end else begin
        target = env.tod.at(vif.cyc) + ns_units(1_000_000);
        target_ns = 96'(target >> 32);
        abs_tod_write(tb_tod_model::CMD_SET, longint'(target_ns / NS_PER_SEC),
                      longint'(target_ns % NS_PER_SEC), wait_seen, applied, response);
      end
      tb_report::check(wait_seen, $sformatf(
                       "[sched] STATUS.TOD_WAIT clear with frame 0 of stream %0d placed", s));
      tb_report::check(expected_frame(s, 0) == null && applied > launch_cycle, $sformatf(
                       "[sched] command applied in cycle %0d, frame 0 of stream %0d keyed for cycle %0d",
                       applied, s, launch_cycle));
      env.wait_cycles(3000);
    end

    // the command acts before frame 0 is placed
    env.regs.stream_cmd(5, STREAM_OP_STOP);
    env.tx_sb.stop_stream(5);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(5);
    for (int s = 2; s < 4; s++) begin
      plan = {};
      start = tod_now() + ns_units(40_000) + 128'(32'h2000_0000 * s);
      env.model.cfg[s].set_start_time(start);
      for (int w = X_START_SEC; w <= X_START_FRAC; w++)
        env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), env.model.cfg[s].sched_ext[w]);
      commit_sched();
      start_timed(s);
      while (tod_now() + ns_units(8000) < start) env.wait_cycles(1);
      env.regs.write(REG_TOD_STEP_SEC, (s == 2) ? 32'hFFFF_FFFF : 32'h0);
      env.regs.write(REG_TOD_STEP_NS, (s == 2) ? 999_900_000 : 100_000);
      tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, (s == 2) ? -1 : 0,
                  (s == 2) ? 999_900_000 : 100_000);
      env.wait_cycles(20);
      check_tod_reads();
      if (s == 2) plan_frames(s, 0, 4, plan);
      else begin
        // START has passed: key_0 is the visit's word plus 24,640 bytes, found from frame 0
        tb_sched_gen g = env.model.sched_start(s, env.now_stime() + 64'd100_000 * WORD_BYTES,
                                               vif.cyc);
        void'(env.model.sched_plan(g, 4, plan));
        foreach (plan[i]) plan[i].floating = 1;
      end
      expect_more(plan);
      drain_tx(100000);
    end

    // a commit that moves START 1 s on with frame 0 placed: frame 0 keeps its key and its START,
    // and the new START acts at the next start, which parks the stream again
    plan = {};
    start = tod_now() + ns_units(40_000) + 128'(32'h7000_0000);
    env.model.cfg[0].set_start_time(start);
    for (int w = X_START_SEC; w <= X_START_FRAC; w++)
      env.regs.write(STREAM_EXT_BASE + 4 * w, env.model.cfg[0].sched_ext[w]);
    commit_sched();
    plan_frames(0, 0, 4, plan);
    expect_more(plan);
    start_timed(0);
    env.model.cfg[0].set_start_time(start + ns_units(NS_PER_SEC));
    for (int w = X_START_SEC; w <= X_START_FRAC; w++)
      env.regs.write(STREAM_EXT_BASE + 4 * w, env.model.cfg[0].sched_ext[w]);
    while (tod_now() + ns_units(1000) < start) env.wait_cycles(1);
    commit_sched();
    drain_tx(100000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h1, "STREAM_RUNNING after the four frames");
    start_timed(0);
    env.wait_cycles(5000);
    env.regs.check_read(REG_STREAM_RUNNING, 32'h1, 32'h1, "STREAM_RUNNING parked on the new START");
    env.regs.stream_cmd(0, STREAM_OP_STOP);

    // a STEP back 20 us before the stop time: the stop key is taken again on the new base, so
    // the stream sends 20 us longer
    plan = {};
    begin
      tb_stream_cfg c = fixed_gap_cfg(64, 2000, 0, 32'h6000, 1);
      c.word[W_TIME_CTRL] = 2;
      c.set_stop_time(tod_now() + ns_units(70_000));
      env.program_stream(1, c);
    end
    commit_sched();
    key = env.safe_start_key();
    plan_frames(1, key, 2000, plan);
    expect_more(plan);
    env.start_stream(1, key);
    env.wait_cycles(4000);
    env.regs.write(REG_TOD_STEP_SEC, 32'hFFFF_FFFF);
    env.regs.write(REG_TOD_STEP_NS, 999_980_000);
    tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, -1, 999_980_000);
    env.wait_cycles(20);
    check_tod_reads();
    begin
      tb_tx_desc again[$];
      tb_tx_desc fresh[$];
      tb_tx_desc next = null;
      plan_frames(1, key, 2000, again);
      tb_report::check(again.size() > plan.size() + 100 && again.size() < 2000, $sformatf(
                       "[sched] test setup: %0d frames before the stop time, %0d before the step",
                       again.size(), plan.size()));
      foreach (env.tx_sb.expected[i])
      if (env.tx_sb.expected[i].stream == 1 && (next == null ||
                                                  env.tx_sb.expected[i].index < next.index))
        next = env.tx_sb.expected[i];
      foreach (again[i]) if (next != null && again[i].index >= next.index) fresh.push_back(again[i]);
      replace_stream(1, fresh);
    end
    drain_tx(100000);
    print_sched_summary();
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h2F, "STREAM_RUNNING after the timed starts");
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask

  // A SECOND COMMAND AND A TRANSMIT RESET DURING THE WAIT
  // A SET waits for a released absolute-time frame and a STEP written during the wait acts with
  // it, in write order, each with the values of its own write. Then a TX_RESET during the wait of a STEP forward flushes the released frame,
  // the STEP applies at once, the skip count is cleared, and a new start goes on from the new time.
  task test_sched_abs_tod_wait();
    tb_tx_desc plan[$];
    tb_tx_desc released;
    tb_stream_cfg c;
    bit [127:0] start;
    bit [127:0] period;
    bit [127:0] target;
    bit [95:0] target_ns;
    bit [31:0] status;
    longint unsigned key;
    longint unsigned key_cycle;
    longint unsigned first;
    longint unsigned applied;
    longint unsigned response;
    longint unsigned k;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 77);
    env.regs.write(REG_TOD_SET_NS, 500_000_000);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 77, 500_000_000);
    settle_tod();

    env.program_stream(0, fixed_gap_cfg(64, 700, 0, 0, 2));
    c = new();
    start = tod_now() + ns_units(20_000);
    period = ns_units(50_000) | 128'h0000_1000;
    c.set_absolute(200, start, period);
    c.set_builder(1, 1, 0, 0, 42, 0, 31'h21);
    c.word[W_FIRST_SEQ] = 32'h7000;
    env.program_stream(1, c);
    commit_sched();
    key = env.safe_start_key();
    plan_frames(0, key, 30000, plan);
    plan_frames(1, 0, 2, plan);
    expect_more(plan);
    env.start_stream(0, key);
    start_timed(1);

    // SET to 1 s after START, and a STEP forward 1 ms written during the wait: both act in write
    // order, in one cycle, with the values of their own writes
    released = expected_frame(1, 1);
    if (released == null) begin
      tb_report::error("[sched] frame 1 of stream 1 is not pending, the test stops");
      return;
    end
    key_cycle = released.key / WORD_BYTES;
    while (vif.cyc + 250 < key_cycle) env.wait_cycles(1);
    target = start + ns_units(NS_PER_SEC + 120_000);
    target_ns = 96'(target >> 32);
    env.regs.write(REG_TOD_SET_SEC, 32'(target_ns / NS_PER_SEC));
    env.regs.write(REG_TOD_SET_NS, 32'(target_ns % NS_PER_SEC));
    env.regs.write(REG_TOD_CMD, TOD_CMD_SET);
    first = env.bus.last_write_addr_cycle;
    env.regs.write(REG_TOD_STEP_SEC, 0);
    env.regs.write(REG_TOD_STEP_NS, 1_000_000);
    env.regs.write(REG_TOD_CMD, TOD_CMD_STEP);
    response = env.bus.last_write_resp_cycle;
    target_ns += 96'(1_000_000);
    env.tod.pend(tb_tod_model::CMD_SET, first, response + TOD_WAIT_CYCLES,
                 longint'(target_ns / NS_PER_SEC), longint'(target_ns % NS_PER_SEC));
    env.regs.read(REG_STATUS, status, RESP_OKAY, 1);
    tb_report::check(status[STATUS_TOD_WAIT], "STATUS.TOD_WAIT clear after the second command");
    env.regs.write(REG_TOD_SET_SEC, 32'd1);
    env.regs.write(REG_TOD_SET_NS, 32'd2);
    env.regs.write(REG_TOD_STEP_SEC, 32'd3);
    env.regs.write(REG_TOD_STEP_NS, 32'd4);
    wait_tod_placed();
    applied = env.tod.epochs[$].cycle;
    $display("[sched] SET and STEP written (response in cycle %0d), applied together in cycle %0d",
             response, applied);
    tb_report::check(applied <= response + TOD_WAIT_CYCLES, "[sched] SET and STEP beyond the bound");
    env.regs.check_read(REG_STATUS, 0, 32'h10, "STATUS.TOD_WAIT once both applied");
    tb_report::check(env.tx_sb.gated_last_cycle >= key_cycle && applied > env.tx_sb.gated_last_cycle,
                     "[sched] the SET and STEP applied before the released frame launched");
    k = tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied));
    tb_report::check(tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied) + ns_units(4000))
                     == k, "[sched] test setup: a key right after the STEP");
    plan = {};
    resume_abs(1, 2, k, 3, plan);
    replace_stream(1, plan);
    env.model.abs_skips[1] = tb_model::skip_count(k - 2);
    wait_gated(4, 100000);
    check_skip_count(1, env.model.abs_skips[1]);

    // STEP forward 1 ms with frame 4 released and nothing on the wire, then a transmit reset
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.tx_sb.stop_stream(0);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(0);
    released = expected_frame(1, 4);
    if (released == null) begin
      tb_report::error("[sched] frame 4 of stream 1 is not pending, the test stops");
      return;
    end
    key_cycle = released.key / WORD_BYTES;
    while (vif.cyc + 250 < key_cycle) env.wait_cycles(1);
    env.regs.write(REG_TOD_STEP_SEC, 0);
    env.regs.write(REG_TOD_STEP_NS, 1_000_000);
    env.regs.write(REG_TOD_CMD, TOD_CMD_STEP);
    env.tod.pend(tb_tod_model::CMD_STEP, env.bus.last_write_addr_cycle,
                 env.bus.last_write_resp_cycle + TOD_WAIT_CYCLES, 0, 1_000_000);
    env.regs.read(REG_STATUS, status, RESP_OKAY, 1);
    tb_report::check(status[STATUS_TOD_WAIT], "STATUS.TOD_WAIT clear while frame 4 waits");
    // the waiting STEP takes effect within 16 cycles of the response that sets TX_RESET
    env.regs.write(REG_CTRL, 1, RESP_OKAY, 1);
    env.tod.pending_last = env.bus.last_write_resp_cycle + 16;
    env.tx_sb.expected = {};
    env.model.abs_skips[1] = 0;
    env.wait_cycles(16);
    env.regs.check_read(REG_STATUS, 32'h2, 32'h12, "STATUS in the transmit reset after the STEP");
    check_tod_reads();
    check_skip_count(1, 0);
    env.wait_cycles(int'(key_cycle > vif.cyc ? key_cycle - vif.cyc : 0) + 100);
    env.regs.write(REG_CTRL, 0);
    env.tx_sb.reset_port();
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h3, "STREAM_RUNNING after the transmit reset");
    check_skip_count(1, 0);
    tb_report::check(env.tx_sb.gated_launches == 4, "[sched] frame 4 launched after the reset");

    // a new start on the stepped time
    plan = {};
    key = env.safe_start_key();
    plan_frames(0, key, 3000, plan);
    first = vif.cyc;
    start_abs_counted(1, first, k);
    resume_abs(1, 0, k, 2, plan);
    expect_more(plan);
    env.start_stream(0, key);
    wait_gated(6, 200000);
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.tx_sb.stop_stream(0);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(0);
    print_sched_summary();
    check_skip_count(1, env.model.abs_skips[1]);
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra after the restart");
    env.check_port_counters();
  endtask

  // ORDER OF ABSOLUTE-TIME AND SCHEDULE-TIME FRAMES
  // Absolute-time frames among dense fixed-gap traffic with the increment 90 ppm slow and fast,
  // and with slews of +50 and -50 ppm running: every frame starts where the model puts it, with
  // the order free only within two columns of an absolute-time frame
  task test_sched_abs_order();
    bit [31:0] inc_frac[2] = '{32'h8F4D_0F7D, 32'h8F6B_426E};
    int n_streams = 4;
    int frames = 30;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 12);
    env.regs.write(REG_TOD_SET_NS, 345_678_901);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 12, 345_678_901);
    settle_tod();
    for (int phase = 0; phase < 4; phase++) begin
      tb_tx_desc plan[$];
      bit [127:0] start;
      longint unsigned key;
      if (phase < 2) begin
        env.regs.write(REG_TOD_INC_FRAC, inc_frac[phase]);
        env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                     env.bus.last_write_resp_cycle + 16, longint'({32'd2, inc_frac[phase]}), 0);
        env.wait_cycles(20);
        pps_pulse();
      end else begin
        if (phase == 2) begin
          env.regs.write(REG_TOD_INC_FRAC, 32'h8F5C_28F4);
          env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                       env.bus.last_write_resp_cycle + 16, longint'({32'd2, 32'h8F5C_28F4}), 0);
          env.wait_cycles(20);
          pps_pulse();
        end
        env.regs.write(REG_TOD_SLEW_FRAC, (phase == 2) ? 32'sd549_756 : -32'sd549_756);
        env.regs.write(REG_TOD_SLEW_CYCLES, 120_000);
        tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, (phase == 2) ? 64'sd549_756 :
                    -64'sd549_756, 120_000);
        env.wait_cycles(20);
        pps_pulse();
      end
      env.program_stream(n_streams, fixed_gap_cfg(64, 300, 0, 32'h9000, 2));
      start = tod_now() + ns_units(30_000);
      for (int s = 0; s < n_streams; s++) begin
        tb_stream_cfg c = new();
        c.set_absolute(64 + 150 * s, start + ns_units(211 * s) + 128'(32'h3000_0000 * s),
                       ns_units(2_900 + 97 * s) | 128'(32'h1234_5678 * (s + phase + 1)));
        c.word[W_REPEAT] = frames;
        c.word[W_FIRST_SEQ] = 32'(phase << 16 | s << 8);
        c.set_builder(1, 1, s % 2, s % 4, (s % 4 == 1) ? 46 : 42, 0, 31'(s + 1));
        env.program_stream(s, c);
      end
      commit_sched();
      key = env.safe_start_key();
      for (int s = 0; s < n_streams; s++) plan_frames(s, 0, frames, plan);
      plan_frames(n_streams, key, 20000, plan);
      expect_more(plan);
      env.start_stream(n_streams, key);
      for (int s = 0; s < n_streams; s++) start_timed(s);
      wait_gated((phase + 1) * n_streams * frames, 200000);
      env.regs.stream_cmd(n_streams, STREAM_OP_STOP);
      env.tx_sb.stop_stream(n_streams);
      env.wait_cycles(1500);
      env.tx_sb.trim_stream(n_streams);
      env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h1F, "STREAM_RUNNING after the phase");
      print_sched_summary();
    end
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra");
    env.check_port_counters();
  endtask

  // STREAM COMMANDS AND COMMITS IN WRITE ORDER
  // Starts queued behind stop commands, written right before or after a STREAM_COMMIT that flips
  // ENABLE: a start written before the commit reads the old bank, one written after it the new
  // bank, so streams 1 and 3 run and streams 0 and 2 stay idle
  task test_sched_cmd_order();
    tb_tx_desc plan[$];
    tb_stream_cfg c;
    longint unsigned key;
    bit enable_old[4] = '{0, 1, 0, 1};
    bit start_first[4] = '{1, 1, 0, 0};
    bit runs[4];
    env.loop_on = 0;
    setup_traffic();
    for (int s = 0; s < 4; s++) begin
      c = fixed_gap_cfg(64 + 64 * s, 3000, 20, 32'(s << 12), s % 4);
      c.word[W_GEN_CTRL][8] = enable_old[s];
      env.program_stream(s, c);
    end
    commit_sched();
    for (int s = 0; s < 4; s++) begin
      c = env.model.cfg[s].copy();
      c.word[W_GEN_CTRL][8] = !enable_old[s];
      env.program_stream(s, c);
    end
    key = env.safe_start_key(2000);
    env.regs.set_start_key(key);
    for (int round = 0; round < 2; round++) begin
      // streams 2 * round and 2 * round + 1, behind six stop commands, the first of them to
      // every stream in round 0
      for (int i = 0; i < 6; i++)
        env.regs.write(REG_STREAM_CMD, {15'd0, round == 0 && i == 0, 6'd0, 2'(STREAM_OP_STOP),
                                        8'(100 + i)}, RESP_OKAY, 1);
      if (!start_first[2*round]) begin
        env.regs.write(REG_CMD, CMD_STREAM_COMMIT, RESP_OKAY, 1);
        env.model.mix_len = mix_shadow_len;
        env.model.mix_weight = mix_shadow_weight;
      end
      for (int s = 2 * round; s < 2 * round + 2; s++)
        env.regs.write(REG_STREAM_CMD, {22'd0, 2'(STREAM_OP_START), 8'(s)}, RESP_OKAY, 1);
      if (start_first[2*round]) env.regs.write(REG_CMD, CMD_STREAM_COMMIT, RESP_OKAY, 1);
      env.regs.wait_commit_idle();
      if (round == 0)
        for (int s = 0; s < 4; s++) begin
          c = env.model.cfg[s].copy();
          c.word[W_GEN_CTRL][8] = !c.word[W_GEN_CTRL][8];
          env.program_stream(s, c);
        end
    end
    // each round's commit flips ENABLE, and a start in write order always reads the bank it met
    for (int s = 0; s < 4; s++) begin
      runs[s] = enable_old[s];
      if (runs[s]) plan_frames(s, key, 20, plan);
    end
    expect_more(plan);
    env.regs.check_read(REG_STREAM_RUNNING, {28'd0, runs[3], runs[2], runs[1], runs[0]}, 32'hF,
                        "STREAM_RUNNING after the starts");
    drain_tx(100000);
    print_sched_summary();
    tb_report::check(env.tx_sb.unexpected == 0, "a start acted with ENABLE from the wrong bank");
    env.check_port_counters();
  endtask

  // STREAM COMMAND JUST AFTER A TRANSMIT RESET
  // A start of a high stream written right after TX_RESET clears, while the scheduler still reads
  // the table, and a STREAM_COMMIT written behind it that clears ENABLE: the commit waits with
  // COMMIT_BUSY set, the start reads the bank active before it, and the stream runs
  task test_sched_cmd_order_reset();
    localparam int STREAM = 250;
    tb_tx_desc plan[$];
    tb_stream_cfg c;
    longint unsigned key;
    bit [31:0] status;
    env.loop_on = 0;
    setup_traffic();
    c = fixed_gap_cfg(128, 3000, 20, 32'h0000_7A00, 1);
    c.word[W_GEN_CTRL][8] = 1;
    env.program_stream(STREAM, c);
    commit_sched();
    c = env.model.cfg[STREAM].copy();
    c.word[W_GEN_CTRL][8] = 0;
    env.program_stream(STREAM, c);

    env.regs.write(REG_CTRL, 1);
    env.wait_cycles(40);
    env.tx_sb.reset_port();
    key = env.safe_start_key(2000);
    env.regs.set_start_key(key);
    env.regs.write(REG_CTRL, 0);
    env.regs.write(REG_STREAM_CMD, {22'd0, 2'(STREAM_OP_START), 8'(STREAM)}, RESP_OKAY, 1);
    env.regs.read(REG_STATUS, status, RESP_OKAY, 1);
    tb_report::check(status[0], "COMMIT_BUSY clear while the table is read after TX_RESET");
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT, RESP_OKAY, 1);
    env.regs.wait_commit_idle();

    plan_frames(STREAM, key, 20, plan);
    expect_more(plan);
    env.regs.check_read(REG_STREAM_RUNNING + 20'(4 * (STREAM / 32)), 32'(1) << (STREAM % 32), '1,
                        "STREAM_RUNNING after the start");
    drain_tx(100000);
    print_sched_summary();
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "the start written before the commit did not act on the old bank");
    env.check_port_counters();
  endtask

  // A STEP DURING A START'S SKIP
  // A start 10^12 periods late, whose skip takes about 250 cycles, and a STEP forward 1 ms written
  // right behind it: the stream goes on from the first index keyed at or after the new time, with
  // no burst of the keys that the step passed, whichever of the two acts first
  task test_sched_abs_start_step();
    tb_tx_desc plan[$];
    tb_stream_cfg c;
    bit [127:0] period;
    longint unsigned key;
    longint unsigned applied;
    longint unsigned k;
    env.loop_on = 0;
    setup_traffic();
    env.regs.write(REG_TOD_SET_SEC, 20_000_000);
    env.regs.write(REG_TOD_SET_NS, 0);
    tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 20_000_000, 0);
    settle_tod();

    env.program_stream(0, fixed_gap_cfg(64, 1000, 0, 0, 2));
    c = new();
    period = ns_units(10_000);
    c.set_absolute(512, tod_now() + ns_units(1_000_000 + 26_500) - 128'(64'd1_000_000_000_000) *
                   period, period);
    c.set_builder(1, 1, 1, 0, 42, 0, 31'h31);
    c.word[W_FIRST_SEQ] = 32'h5000;
    env.program_stream(1, c);
    commit_sched();
    key = env.safe_start_key();
    plan_frames(0, key, 4000, plan);
    expect_more(plan);
    env.start_stream(0, key);
    env.wait_cycles(2000);

    start_timed(1);
    env.regs.write(REG_TOD_STEP_SEC, 0);
    env.regs.write(REG_TOD_STEP_NS, 1_000_000);
    tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, 0, 1_000_000);
    wait_tod_placed();
    applied = env.tod.epochs[$].cycle;
    k = tb_model::abs_index_at(env.model.cfg[1], env.tod.at(applied));
    tb_report::check(k > 64'd999_999_999_900 && tb_model::abs_index_at(
                     env.model.cfg[1], env.tod.at(applied) + ns_units(4000)) == k,
                     $sformatf("[sched] test setup: index %0d after the STEP", k));
    env.model.abs_skips[1] = tb_model::skip_count(k);
    plan = {};
    resume_abs(1, 0, k, 3, plan);
    expect_more(plan);
    wait_gated(3, 100000);
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.tx_sb.stop_stream(0);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(0);
    env.tx_sb.trim_stream(1);
    print_sched_summary();
    check_skip_count(1, env.model.abs_skips[1]);
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra after the start and the STEP");
    env.check_port_counters();
  endtask

  // RELEASE RATE OF ONE FAST STREAM
  // A fixed-gap stream of 64-byte frames at 2.875 cycles a frame (+GAP sets its gap), keyed one
  // column off the word grid, beside a rate stream of PERIOD 3000 + 1/3 and a stepped stream of
  // 64 to 1518 bytes, 98 percent of the port in all: the port is not overbooked, so every frame
  // starts where the model puts it, and a stream whose releases fell to one every 4 cycles would
  // fall behind its keys
  task test_sched_release_rate();
    tb_tx_desc plan[$];
    tb_stream_cfg c;
    longint unsigned base;
    longint unsigned span;
    int frames;
    int gap;
    int stepped_gap;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 20000;
    if (!$value$plusargs("GAP=%d", gap)) gap = 20;
    if (!$value$plusargs("STEPPED_GAP=%d", stepped_gap)) stepped_gap = 20000;
    span = longint'(frames) * longint'(72 + gap);
    env.loop_on = 0;
    setup_traffic();
    env.program_stream(0, fixed_gap_cfg(64, gap, frames, 0, 2));
    c = new();
    c.set_rate(3000, 1, 3, 64);
    c.set_builder(1, 1, 0, 2, 42, 0, 31'h0);
    c.word[W_FIRST_SEQ] = 32'h7000;
    env.program_stream(7, c);
    c = fixed_gap_cfg(64, stepped_gap, 0, 32'hC800, 3);
    c.word[W_GEN_CTRL][5:4] = 1;
    c.word[W_LEN_B] = 1518;
    c.word[W_LEN_STEP] = 100;
    env.program_stream(200, c);
    commit_sched();
    base = env.safe_start_key(1000) & ~longint'(WORD_BYTES - 1);
    plan_frames(0, base + COLUMN_BYTES, frames, plan);
    plan_frames(7, base, int'(span / 3000) + 50, plan);
    plan_frames(200, base, int'(span / longint'(72 + stepped_gap)) + 50, plan);
    expect_more(plan);
    env.start_stream(7, base);
    env.start_stream(200, base);
    env.start_stream(0, base + COLUMN_BYTES);
    for (int waited = 0; expected_frame(0, frames - 1) != null && waited < int'(span / WORD_BYTES) +
         20000; waited += 10)
      env.wait_cycles(10);
    tb_report::check(expected_frame(0, frames - 1) == null, "[tx] stream 0 never finished");
    env.regs.stream_cmd(7, STREAM_OP_STOP);
    env.regs.stream_cmd(200, STREAM_OP_STOP);
    env.tx_sb.stop_stream(7);
    env.tx_sb.stop_stream(200);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(7);
    env.tx_sb.trim_stream(200);
    print_sched_summary();
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask
