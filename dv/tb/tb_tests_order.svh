  // ORDER HELPERS
  // Clears ENABLE of a stream in the shadow bank
  task disable_stream(int stream);
    env.regs.write(STREAM_TABLE_BASE + 20'(stream * STREAM_STRIDE), 0);
  endtask

  // Frames still expected from the given streams
  function int frames_left(int streams[$]);
    int left = 0;
    foreach (env.tx_sb.expected[i])
    if (!env.tx_sb.expected[i].droppable && env.tx_sb.expected[i].stream inside {streams}) left++;
    return left;
  endfunction

  task wait_streams_sent(int streams[$], int limit_cycles);
    int waited = 0;
    while (frames_left(streams) != 0 && waited < limit_cycles) begin
      env.wait_cycles(50);
      waited += 50;
    end
  endtask

  // A START of every stream, a START of a low stream and a STREAM_COMMIT that flips the low
  // stream's ENABLE, written back to back with 0 to 8 idle cycles between them. A runner with
  // ENABLE clear keeps running, so the start of every stream has streams to walk past. Both
  // starts read the bank active before the commit:
  //   kind 0: ENABLE of the low stream 0 to 1, it stays idle
  //   kind 1: ENABLE of the low stream 1 to 0, it starts at START_KEY
  // Up to five other streams have ENABLE set in both banks and start at START_KEY too.
  task test_sched_all_start_race();
    int trials;
    int wrong = 0;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 40;
    env.loop_on = 0;
    setup_traffic();
    for (int s = 0; s < NUM_TX_STREAMS; s++) disable_stream(s);
    commit_sched();

    for (int trial = 0; trial < trials; trial++) begin
      tb_tx_desc plan[$];
      int kind = trial % 2;
      int low = $urandom_range(7);
      int runner = $urandom_range(255, 8);
      int others[$];
      int watched[$];
      int gap_start = $urandom_range(8);
      int gap_commit = $urandom_range(8);
      int count = $urandom_range(5);
      longint unsigned runner_key;
      longint unsigned race_key;
      longint unsigned response;
      bit [31:0] running[8];
      tb_stream_cfg c;

      // streams that ENABLE starts, all apart from the low stream and the runner
      while (others.size() < count) begin
        int s = $urandom_range(255);
        if (s != low && s != runner && !(s inside {others})) others.push_back(s);
      end

      // the old bank, with the runner started while its ENABLE is still set
      env.program_stream(runner, race_cfg(64, 400, 32'h0F00_0000 + 32'(trial << 12), 1));
      env.program_stream(low, race_cfg(64 + 8 * (trial % 8), 600, 32'h0100_0000 + 32'(trial << 12),
                                       kind == 1));
      env.model.cfg[low].word[W_REPEAT] = 6;
      env.regs.write(STREAM_TABLE_BASE + 20'(low * STREAM_STRIDE + 4 * W_REPEAT), 6);
      foreach (others[i]) begin
        c = fixed_gap_cfg(64 + 40 * i, 200 + 16 * i, 6, 32'h0200_0000 + 32'(i << 20) + 32'(trial),
                          i % 4);
        env.program_stream(others[i], c);
      end
      commit_sched();
      runner_key = env.safe_start_key();
      plan_frames(runner, runner_key, 400, plan);
      expect_more(plan);
      plan = {};
      env.start_stream(runner, runner_key);

      // ENABLE of the runner cleared, which changes none of its frames
      c = env.model.cfg[runner].copy();
      c.word[W_GEN_CTRL][8] = 0;
      env.program_stream(runner, c);
      commit_sched();

      // the new bank in the shadow
      c = env.model.cfg[low].copy();
      c.word[W_GEN_CTRL][8] = kind == 0;
      env.program_stream(low, c);
      race_key = env.safe_start_key(1000);
      env.regs.set_start_key(race_key);
      env.wait_cycles($urandom_range(300));

      // the race
      env.bus.random_timing = 0;
      race_write(REG_STREAM_CMD, {15'd0, 1'b1, 6'd0, 2'(STREAM_OP_START), 8'd0});
      env.wait_cycles(gap_start);
      race_cmd(low, STREAM_OP_START);
      env.wait_cycles(gap_commit);
      race_commit(response);
      env.bus.random_timing = 1;

      // expected frames
      watched = others;
      if (kind == 1) watched.push_back(low);
      foreach (watched[i]) plan_frames(watched[i], race_key, 6, plan);
      expect_more(plan);
      plan = {};
      env.wait_cycles(300);
      for (int w = 0; w < 8; w++) env.regs.read(REG_STREAM_RUNNING + 20'(4 * w), running[w]);
      if (running[low/32][low%32] != kind && wrong++ < 10)
        tb_report::error($sformatf(
                         "[sched] trial %0d kind %0d: low stream %0d STREAM_RUNNING %0d after the race (gaps %0d, %0d)",
                         trial, kind, low, running[low/32][low%32], gap_start, gap_commit));
      if (!running[runner/32][runner%32] && wrong++ < 10)
        tb_report::error($sformatf("[sched] trial %0d: runner %0d stopped by the start of every stream",
                                   trial, runner));
      foreach (others[i])
      if (!running[others[i]/32][others[i]%32] && wrong++ < 10)
        tb_report::error($sformatf("[sched] trial %0d: stream %0d not started by the start of every stream",
                                   trial, others[i]));
      $display(
          "[sched] trial %0d kind %0d: low stream %0d, runner %0d, %0d others, gaps %0d and %0d, commit response in cycle %0d",
          trial, kind, low, runner, others.size(), gap_start, gap_commit, response);

      // every started stream sent, then the runner stopped and ENABLE cleared everywhere
      wait_streams_sent(watched, 20_000);
      foreach (env.tx_sb.expected[i])
      if (env.tx_sb.expected[i].stream inside {watched} && wrong++ < 10)
        tb_report::error($sformatf("[sched] trial %0d: stream %0d seq 0x%08x never started", trial,
                                   env.tx_sb.expected[i].stream, env.tx_sb.expected[i].seq));
      env.tx_sb.stop_stream(runner);
      env.regs.stream_cmd(runner, STREAM_OP_STOP);
      env.wait_cycles(1000);
      env.tx_sb.trim_stream(runner);
      foreach (watched[i]) env.tx_sb.trim_stream(watched[i]);
      disable_stream(runner);
      disable_stream(low);
      foreach (others[i]) disable_stream(others[i]);
      commit_sched();
    end
    print_sched_summary();
    env.regs.check_read(REG_STREAM_RUNNING, 0, '1, "STREAM_RUNNING after the trials");
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask

  // A START written 0 to 400 cycles after TX_RESET is cleared, with a STREAM_COMMIT that flips
  // the stream's ENABLE right behind it, while the sweep after the reset may still be reading
  // the table. The start reads the bank active before the commit:
  //   kind 0: ENABLE 1 to 0, the stream starts at START_KEY
  //   kind 1: ENABLE 0 to 1, the stream stays idle
  task test_sched_reset_start_race();
    localparam int RUNNER = 9;
    int raced[10] = '{0, 1, 5, 17, 40, 99, 128, 200, 254, 255};
    int delays[14] = '{0, 1, 2, 3, 5, 8, 13, 21, 40, 80, 150, 230, 320, 400};
    int trials;
    int wrong = 0;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 28;
    env.loop_on = 0;
    setup_traffic();
    for (int trial = 0; trial < trials; trial++) begin
      tb_tx_desc plan[$];
      int kind = trial % 2;
      int stream = raced[(trial / 2) % 10];
      int delay = delays[(trial / 2) % 14];
      bit starts = kind == 0;
      longint unsigned key;
      longint unsigned race_key;
      longint unsigned response;
      bit [31:0] running;
      int unsigned aborted_before;
      int unsigned sent_before;
      tb_stream_cfg c;
      if (stream == RUNNER) stream = RUNNER + 1;

      // the old bank, and traffic on the runner when the reset comes
      env.program_stream(RUNNER, fixed_gap_cfg(256, 60, 0, 32'h0F00_0000, 1));
      c = race_cfg(64 + 8 * (trial % 8), 500, 32'h0100_0000 + 32'(trial << 12), starts);
      c.word[W_REPEAT] = 6;
      env.program_stream(stream, c);
      commit_sched();
      key = env.safe_start_key();
      plan_frames(RUNNER, key, 2000, plan);
      expect_more(plan);
      plan = {};
      env.start_stream(RUNNER, key);

      // the new bank in the shadow
      c = env.model.cfg[stream].copy();
      c.word[W_GEN_CTRL][8] = !starts;
      env.program_stream(stream, c);
      sent_before = env.tx_sb.matched;
      while (env.tx_sb.matched < sent_before + 4) env.wait_cycles(10);
      env.wait_cycles($urandom_range(60));
      race_key = env.safe_start_key(800 + delay);
      env.regs.set_start_key(race_key);

      // START_KEY past the lead of a start after the delay, and the transmit reset in
      // mid-traffic; a frame that it cuts was started and is counted
      aborted_before = env.tx_mon.aborted;
      env.regs.write(REG_CTRL, 1);
      env.wait_cycles(40);
      if (env.tx_mon.aborted == aborted_before + 1) begin
        tb_tx_desc d = env.tx_sb.expected[0];
        env.model.counter[PC_TX_FRAMES]++;
        env.model.counter[PC_TX_BYTES] += d.len;
        env.model.an.tx_frame(d.len, env.tx_mon.start_cycle);
      end
      env.tx_sb.expected = {};
      env.tx_sb.reset_port();

      // the race
      env.bus.random_timing = 0;
      race_write(REG_CTRL, 0);
      env.wait_cycles(delay);
      race_cmd(stream, STREAM_OP_START);
      race_commit(response);
      env.bus.random_timing = 1;

      if (starts) begin
        plan_frames(stream, race_key, 6, plan);
        expect_more(plan);
        plan = {};
      end
      env.wait_cycles(300);
      env.regs.read(REG_STREAM_RUNNING + 20'(4 * (stream / 32)), running);
      $display("[sched] trial %0d kind %0d: stream %0d, start %0d cycles after TX_RESET, commit response in cycle %0d",
               trial, kind, stream, delay, response);
      wait_streams_sent('{stream}, 5_000);
      if (running[stream%32] != starts || env.tx_sb.expected.size() != 0) begin
        tb_report::error($sformatf(
                         "[sched] trial %0d kind %0d: stream %0d started %0d cycles after TX_RESET, STREAM_RUNNING %0d, %0d of its frames never started",
                         trial, kind, stream, delay, running[stream%32],
                         env.tx_sb.expected.size()));
        wrong++;
      end
      env.tx_sb.expected = {};
      env.regs.stream_cmd(stream, STREAM_OP_STOP);
      env.wait_cycles(200);
    end
    print_sched_summary();
    $display("[sched] %0d of %0d trials wrong", wrong, trials);
    env.regs.check_read(REG_STREAM_RUNNING, 0, '1, "STREAM_RUNNING after the trials");
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    env.check_port_counters();
  endtask
