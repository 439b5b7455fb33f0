  // ABSOLUTE-TIME HELPERS
  // Key index that a start written now skips to, the same at the first and the last cycle in
  // which the command can act
  task start_abs_counted(int stream, longint unsigned first_cycle, output longint unsigned k);
    longint unsigned last;
    longint unsigned k_last;
    start_timed(stream);
    last = env.bus.last_write_resp_cycle + 16;
    k = tb_model::abs_index_at(env.model.cfg[stream], env.tod.at(first_cycle) +
                               ns_units(ABS_START_SKIP_NS));
    k_last = tb_model::abs_index_at(env.model.cfg[stream], env.tod.at(last) +
                                    ns_units(ABS_START_SKIP_NS));
    tb_report::check(k == k_last, $sformatf(
                     "[sched] test setup: stream %0d skips %0d or %0d", stream, k, k_last));
    env.model.abs_skips[stream] = 32'(k);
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
                     output longint unsigned response);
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
    env.tod.pend(kind, env.bus.last_write_addr_cycle, response + TOD_WAIT_CYCLES, a, b);
    env.regs.read(REG_STATUS, status, RESP_OKAY, 1);
    wait_seen = status[STATUS_TOD_WAIT];
    wait_tod_placed();
    applied = env.tod.epochs[$].cycle;
    $display("[sched] %s %0d %0d written (response in cycle %0d), applied in cycle %0d",
             kind.name(), a, b, response, applied);
    tb_report::check(applied <= response + TOD_WAIT_CYCLES, $sformatf(
                     "[sched] %s applied %0d cycles after its response, bound %0d",
                     kind.name(), applied - response, TOD_WAIT_CYCLES));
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
    env.drain(200000);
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
  // 2 ms skips the indices keyed before the new time, beside a fixed-gap stream that never waits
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
    resume_abs(1, 2, next_k, 2, plan);
    replace_stream(1, plan);
    wait_gated(4, 200000);
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.tx_sb.stop_stream(0);
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(0);
    env.tx_sb.trim_stream(1);
    env.wait_cycles(500);
    print_sched_summary();
    check_skip_count(1, 32'(next_k - 2));
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra after the SETs");
    env.check_port_counters();
  endtask
