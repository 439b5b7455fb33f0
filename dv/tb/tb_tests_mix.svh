// Top-level tests of mixed traffic: all modes over 256 streams with the builder's IPv4 templates.
typedef class tb_release_chooser;

class tb_tests_mix;
  tb_tests base;
  tb_env env;
  virtual tb_if vif;

  // every start, so that a stream can be planned again from it after a commit
  tb_stream_cfg start_cfg[NUM_TX_STREAMS];
  longint unsigned start_key[NUM_TX_STREAMS];
  longint unsigned start_cycle[NUM_TX_STREAMS];
  longint unsigned start_index[NUM_TX_STREAMS];
  bit started[NUM_TX_STREAMS];

  // template slots: untagged, one VLAN tag, two tags, untagged with an IPv4 option
  int mix_slots[4] = '{0, 1, 4, 5};

  // commits at a release of stream 0, decided by the frame that was released then
  tb_stream_cfg release_configs[$];
  int release_switch[$];
  bit release_pending;
  int unsigned release_index;
  bit [31:0] release_seq;
  int release_old_len;
  int release_new_len;
  int release_taken[2];  // rounds whose frame kept the old, or took the new configuration

  function new(tb_tests base);
    this.base = base;
    env = base.env;
    vif = base.vif;
  endfunction

  task run(string name);
    case (name)
      "mix_traffic": test_mix_traffic();
      "mix_commit_launch": test_mix_commit_launch();
      default: tb_report::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // HELPERS
  // Shortest frame whose signature, placed from the end, leaves the IPv4 header and the UDP
  // ports and length alone, so the dissected checksum and lengths stay valid
  function int shortest(int slot);
    return base.fbld_udp_offset[slot] + 6 + 24;
  endfunction

  // Plans a stream from its start and remembers the start for a later commit
  function void plan_start(int stream, longint unsigned key, int count, ref tb_tx_desc plan[$],
                           input longint unsigned first_index = 0);
    start_cfg[stream] = env.model.cfg[stream].copy();
    start_key[stream] = key;
    start_cycle[stream] = vif.cyc;
    start_index[stream] = first_index;
    started[stream] = 1;
    base.plan_frames(stream, key, count, plan, first_index);
  endfunction

  // Frames of a stream again after a commit that acted before frame j0 was released: the
  // frames before it keep the start configuration, the rest follow the new one
  function void replan(int stream, int unsigned j0, tb_stream_cfg now_cfg, ref tb_tx_desc plan[$]);
    tb_sched_gen g;
    tb_tx_desc skipped[$];
    env.model.cfg[stream] = start_cfg[stream];
    g = env.model.sched_start(stream, start_key[stream], start_cycle[stream], start_index[stream]);
    env.model.cfg[stream] = now_cfg;
    void'(env.model.sched_plan(g, int'(j0), skipped));
    env.model.sched_recommit(g, now_cfg);
    void'(env.model.sched_plan(g, 100000, plan));
  endfunction

  // Expected frames of one stream from frame j0 on are replaced
  function void replace_from(int stream, int unsigned j0, tb_tx_desc fresh[$]);
    tb_tx_desc kept[$];
    foreach (env.tx_sb.expected[i])
    if (env.tx_sb.expected[i].stream != stream || env.tx_sb.expected[i].index < j0)
      kept.push_back(env.tx_sb.expected[i]);
    env.tx_sb.expected = kept;
    base.expect_more(fresh);
  endfunction

  // Whether any expected frame of a stream has its launch point in a schedule-time window
  function bit keyed_in(int stream, longint unsigned low, longint unsigned high);
    foreach (env.tx_sb.expected[i])
    if (env.tx_sb.expected[i].stream == stream && env.tx_sb.expected[i].key >= low &&
        env.tx_sb.expected[i].key <= high)
      return 1;
    return 0;
  endfunction

  // First expected frame of a stream keyed after a schedule time, -1 if none
  function int first_after(int stream, longint unsigned point);
    int first = -1;
    foreach (env.tx_sb.expected[i])
    if (env.tx_sb.expected[i].stream == stream && env.tx_sb.expected[i].key > point &&
        (first < 0 || int'(env.tx_sb.expected[i].index) < first))
      first = env.tx_sb.expected[i].index;
    return first;
  endfunction

  task write_word(int stream, int word, bit [31:0] value);
    env.regs.write(STREAM_TABLE_BASE + 20'(stream * STREAM_STRIDE + 4 * word), value);
  endtask

  // One stream of the mixed run: header modifiers and the IPv4 correction on every template
  function tb_stream_cfg mix_stream(int stream, int mode, int frames);
    tb_stream_cfg c = new();
    int slot = mix_slots[(stream / 4) % 4];
    int o = base.fbld_ip_offset[slot];
    int u = base.fbld_udp_offset[slot];
    int length_modes[8] = '{2, 3, 2, 3, 0, 1, 2, 3};
    int length_mode = length_modes[(stream / 16) % 8];
    int low = shortest(slot);
    tb_cfg_stream draw = new();
    tb_cfg_stream spacing = new();
    tb_cfg_modifier field = new();
    draw.limit_length(low, 1518);
    draw.draw();
    c.set_fixed_gap(draw.length, 0);
    c.word[W_GEN_CTRL][1:0] = 2'(mode);
    c.word[W_REPEAT] = frames;
    c.word[W_FIRST_SEQ] = draw.first_seq;
    case (length_mode)
      1: begin
        c.word[W_GEN_CTRL][5:4] = 1;
        c.word[W_LEN_A] = low;
        c.word[W_LEN_B] = 1518;
        c.word[W_LEN_STEP] = draw.step;
      end
      2: begin
        draw.limit_length(low, low + 20);
        draw.draw();
        c.set_lengths(2, draw.length, 0, draw.len_seed);
        draw.limit_length(low + 60, 1518);
        draw.draw();
        c.word[W_LEN_B] = (stream % 32 == 7) ? 9216 : draw.length;
      end
      3: c.set_lengths(3, low, 0, draw.len_seed);
      default: ;
    endcase
    spacing.limit_gap(880000, 920000);
    spacing.limit_period(900000, 940000, 999);
    if (mode == 2) spacing.limit_gap(0, 3000);
    spacing.limit_burst_gap(1800000, 1840000);
    spacing.limit_abs_period(72_000, 75_000);
    spacing.draw();
    case (mode)
      0: c.word[W_GAP] = spacing.gap;
      1: begin
        c.word[W_PERIOD_LO] = 32'(spacing.period);
        // a few rate streams carry a remainder, which a commit restarts
        if (stream % 32 == 1) begin
          c.word[W_PERIOD_REM] = (spacing.remainder == 0) ? 1 : spacing.remainder;
          c.word[W_PERIOD_DEN] = 999;
        end
      end
      2: begin
        c.word[W_GAP] = spacing.gap;
        c.word[W_BURST_LEN] = 2 + stream % 2;
        c.word[W_BURST_GAP] = spacing.burst_gap;
        c.word[W_REPEAT] = (frames + 1) / 2;
      end
      default: begin
        bit [127:0] period = ns_units(spacing.abs_period_ns) | 128'(spacing.abs_period_frac);
        c.sched_ext_on = 1;
        c.sched_ext[X_ABS_PERIOD_SEC] = 0;
        c.sched_ext[X_ABS_PERIOD_NS] = 32'(period >> 32);
        c.sched_ext[X_ABS_PERIOD_FRAC] = period[31:0];
      end
    endcase
    if (mode != 3 && (stream % 16) inside {4, 5, 6}) c.word[W_TIME_CTRL][0] = 1;
    if (stream % 32 == 9) c.word[W_TIME_CTRL][1] = 1;
    if (c.word[W_TIME_CTRL] != 0) c.sched_ext_on = 1;
    c.set_builder(1, 1, (stream / 8) % 2, slot, base.fbld_tpl_len[slot], 0, draw.prbs_seed);
    if (stream % 64 == 13) c.word[W_BLD_CTRL][4] = 1;

    // MAC source counting, IPv4 source at random within a mask, destination counting, a UDP port
    field.step_max = 3;
    field.draw_counter();
    tb_tests::set_modifier(c, 0, MOD_INCREMENT, 11, 8, stream, 8'hFF, field.step);
    tb_tests::set_ipv4(c, o);
    field.step_max = 40;
    field.draw_random(32'h00FF_FFFF);
    tb_tests::set_modifier(c, 1, MOD_RANDOM, o + 15, 32, field.start, 0, 0, field.mask);
    field.draw_counter();
    tb_tests::set_modifier(c, 2, (stream % 2) ? MOD_INCREMENT : MOD_DECREMENT, o + 19,
                           field.width, field.start, field.end_value, field.step);
    field.draw_random();
    if (stream % 3 == 0)
      tb_tests::set_modifier(c, 3, MOD_DECREMENT, u + 1, 16, 16'(3000 + stream),
                             16'(2990 + stream), 1);
    else tb_tests::set_modifier(c, 3, MOD_RANDOM, u + 3, 16, field.start, 0, 0, 32'h00FF);
    return c;
  endfunction

  // New generator and length settings for a commit in traffic; modifiers and templates stay
  function tb_stream_cfg changed_stream(int stream, tb_stream_cfg old);
    tb_stream_cfg c = old.copy();
    int slot = mix_slots[(stream / 4) % 4];
    int low = shortest(slot);
    tb_cfg_stream draw = new();
    draw.limit_length(low + 100, 9216);
    draw.limit_gap((c.mode() == 2) ? 0 : 600000, (c.mode() == 2) ? 8000 : 640000);
    draw.limit_period(650000, 690000);
    draw.limit_burst_gap(1400000, 1440000);
    draw.draw();
    case (c.len_mode())
      2: c.set_lengths(3, low, 0, c.word[W_LEN_SEED]);
      3: c.set_lengths(2, low, draw.length, c.word[W_LEN_SEED]);
      default: c.set_lengths(2, low + 10, 1518, c.word[W_LEN_SEED]);
    endcase
    case (c.mode())
      0: c.word[W_GAP] = draw.gap;
      1: c.word[W_PERIOD_LO] = 32'(draw.period);
      2: begin
        c.word[W_BURST_LEN] = 5 - c.burst_len();
        c.word[W_GAP] = draw.gap;
        c.word[W_BURST_GAP] = draw.burst_gap;
      end
      default: ;
    endcase
    c.word[W_BLD_CTRL][2] = !c.word[W_BLD_CTRL][2];
    return c;
  endfunction

  // MIXED TRAFFIC
  // 256 streams in the four modes (or one with +MODE, or modes 0 to 2 with +SCHEDULE_TIME_ONLY),
  // random, weighted, stepped and fixed lengths on IPv4 templates with no, one and two VLAN tags,
  // modifiers and the IPv4 correction, timed starts and stops, absolute-time keys at random
  // column phases and a STREAM_COMMIT during traffic; looped back and dissected by tshark
  task test_mix_traffic();
    tb_tx_desc plan[$];
    longint unsigned key_base;
    bit [127:0] tod_base;
    int frames = 4;
    int only_mode = -1;
    int lengths[MIX_ENTRIES] = '{72, 128, 256, 512, 888, 1024, 1518, 9216};
    int weights[MIX_ENTRIES] = '{5, 1, 1, 2, 1, 1, 3, 1};
    bit schedule_time_only = $test$plusargs("SCHEDULE_TIME_ONLY");
    void'($value$plusargs("MODE=%d", only_mode));
    base.fbld_setup();
    env.channel.delay_columns = 1300;
    env.channel.check_exact = 1;
    env.tx_sb.open_pcap({env.out_dir, "/mix_traffic.pcap"}, {env.out_dir, "/mix_traffic.list"});
    base.write_mix(lengths, weights);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      int mode = (only_mode >= 0) ? only_mode : schedule_time_only ? s % 3 : s % 4;
      env.program_stream(s, mix_stream(s, mode, frames));
    end
    base.commit_sched();

    // start and stop times once the table is written, so that every start lies ahead
    tod_base = base.tod_now() + ns_units(100_000);
    key_base = env.now_stime() + longint'(100_000 * 12.5);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      longint unsigned offset = longint'($urandom_range(0, 1000000));
      if (!c.sched_ext_on) continue;
      c.set_start_time(tod_base + ns_units(offset / 12.5) + 128'($urandom));
      if (c.stop_at()) c.set_stop_time(tod_base + ns_units(offset / 12.5 + 100_000));
      for (int w = X_START_SEC; w <= X_STOP_NS; w++)
        env.regs.write(STREAM_EXT_BASE + 20'(s * STREAM_STRIDE + 4 * w), c.sched_ext[w]);
    end
    base.commit_sched();
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = env.model.cfg[s];
      longint unsigned key = key_base + longint'($urandom_range(0, 1000000));
      if (c.mode() == 3 || c.start_at()) begin
        plan_start(s, 0, 1000, plan);
        base.start_timed(s);
      end else begin
        plan_start(s, key, 1000, plan);
        env.start_stream(s, key);
      end
    end
    tb_report::check(env.now_stime() + START_LEAD_BYTES < key_base,
                     "[mix] test setup: start commands too late for the first keys");
    base.expect_more(plan);

    // a commit once every start time has passed
    while (env.now_stime() < key_base + 2_000_000) env.wait_cycles(100);
    commit_in_traffic();

    env.drain(800000);
    env.tx_sb.close_pcap();
    base.print_sched_summary();
    tb_report::check(env.tx_sb.unexpected == 0, "frames that no stream should have sent");
    tb_report::check(env.channel.exact_mismatches == 0,
                     "channel did not reproduce the transmit words");
    for (int s = 0; s < NUM_TX_STREAMS; s += 3) env.check_stream_results(s, 0);
    env.check_port_counters();
  endtask

  // A STREAM_COMMIT that changes the lengths, spacing and payload of some streams while every
  // stream runs. Which frames were released when it acted is known only for a frame keyed far
  // from it, so the commit is placed where no changed stream and no rate stream with a
  // remainder (whose remainder it restarts) has a frame keyed from 16,384 bytes before it to
  // 28,672 after it, beyond the release lead of 24,640 bytes.
  task commit_in_traffic();
    localparam longint unsigned BEFORE = 16384 + 2048;
    localparam longint unsigned AFTER = 28672 + 2048;
    longint unsigned target;
    longint unsigned point;
    longint unsigned accepted;
    int chosen[$];
    bit found = 0;
    bit restarted[NUM_TX_STREAMS];
    tb_stream_cfg new_cfg[NUM_TX_STREAMS];
    for (target = vif.cyc + 2500; target < vif.cyc + 40000; target += 50) begin
      bit clear = 1;
      point = target * WORD_BYTES;
      for (int s = 0; s < NUM_TX_STREAMS && clear; s++) begin
        tb_stream_cfg c = env.model.cfg[s];
        if (c.mode() == 1 && c.word[W_PERIOD_DEN] != 0 &&
            keyed_in(s, point - BEFORE, point + AFTER))
          clear = 0;
        if (c.stop_at()) begin
          longint unsigned stop = env.model.tod_column(c.stop_time(), start_cycle[s]);
          if (stop + BEFORE + 51200 >= point && stop <= point + AFTER + 51200) clear = 0;
        end
      end
      if (clear) begin
        found = 1;
        break;
      end
    end
    if (!found) begin
      tb_report::error("[mix] test setup: no commit point clear of the rate streams");
      return;
    end

    // streams to change: frames left on both sides, none keyed near the commit, and a next
    // key after the change that lies beyond the release lead, so that the clamp never acts
    foreach (restarted[s]) restarted[s] = 0;
    for (int s = 0; s < NUM_TX_STREAMS && chosen.size() < 24; s += 5) begin
      tb_stream_cfg old = env.model.cfg[s];
      tb_tx_desc trial[$];
      int j0 = first_after(s, point);
      if (!started[s] || j0 < 1 || keyed_in(s, point - BEFORE, point + AFTER) || old.stop_at())
        continue;
      new_cfg[s] = changed_stream(s, old);
      replan(s, j0, new_cfg[s], trial);
      env.model.cfg[s] = old;
      if (trial.size() == 0 || trial[0].key <= point + AFTER) continue;
      chosen.push_back(s);
      restarted[s] = 1;
    end
    $display("[mix] shadow writes from cycle %0d, commit planned for cycle %0d", vif.cyc, target);
    foreach (chosen[i]) begin
      int s = chosen[i];
      for (int w = 0; w < 32; w++)
      if (new_cfg[s].word[w] != env.model.cfg[s].word[w]) write_word(s, w, new_cfg[s].word[w]);
    end
    for (int s = 0; s < NUM_TX_STREAMS; s++)
    if (env.model.cfg[s].mode() == 1 && env.model.cfg[s].word[W_PERIOD_DEN] != 0 && started[s] &&
        !restarted[s]) begin
      new_cfg[s] = env.model.cfg[s].copy();
      restarted[s] = 1;
    end
    tb_report::check(vif.cyc + 20 < target,
                     "[mix] test setup: shadow writes ran past the commit point");
    while (vif.cyc + 3 < target) env.wait_cycles(1);
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT, RESP_OKAY, 1);
    accepted = env.bus.last_write_addr_cycle;
    tb_report::check(accepted * WORD_BYTES + 2048 >= point &&
                     (env.bus.last_write_resp_cycle + 16) * WORD_BYTES <= point + 2048,
                     $sformatf("[mix] commit accepted in cycle %0d, answered in %0d, planned %0d",
                               accepted, env.bus.last_write_resp_cycle, target));
    $display("[mix] STREAM_COMMIT in cycle %0d changes streams %p", accepted, chosen);

    // frames after the commit point are generated again from the committed state
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_tx_desc fresh[$];
      int j0;
      if (!restarted[s]) continue;
      j0 = first_after(s, point);
      if (j0 < 0) continue;
      replan(s, j0, new_cfg[s], fresh);
      replace_from(s, j0, fresh);
    end
    env.regs.wait_commit_idle();
  endtask

  // SHADOW COMMIT IN THE CYCLE OF A LAUNCH
  // A burst stream and an absolute-time stream, each with commits written to act within a few
  // cycles of one of its launches: the launching frame keeps the old configuration, the next
  // frame follows it at the new spacing with the new lengths
  task test_mix_commit_launch();
    localparam int ROUNDS = 6;
    tb_stream_cfg c[2];
    tb_stream_cfg other;
    tb_tx_desc plan[$];
    longint unsigned key;
    int lengths[MIX_ENTRIES] = '{70, 90, 110, 130, 1500, 3000, 64, 9216};
    int weights[MIX_ENTRIES] = '{3, 0, 1, 7, 2, 2, 1, 1};
    bit skip_absolute = $test$plusargs("SCHEDULE_TIME_ONLY");
    bit dense = $test$plusargs("DENSE");
    longint unsigned dense_key;
    tb_stream_cfg configs[2][$];
    int switch_at[2][$];
    env.loop_on = 0;
    base.setup_traffic();
    base.write_mix(lengths, weights);

    // stream 0 in bursts of three, stream 1 on absolute keys, stream 2 a rate stream around them
    c[0] = base.fixed_gap_cfg(300, 30000, 0, 32'h7FFF_FFF0, 0);
    c[0].word[W_GEN_CTRL][1:0] = 2;
    c[0].word[W_BURST_LEN] = 3;
    c[0].word[W_BURST_GAP] = 50000;
    c[0].word[W_LEN_SEED] = 32'hB0B5_0001;
    c[1] = new();
    c[1].set_absolute(200, base.tod_now() + ns_units(60_000) + 128'h6A09_E667,
                      ns_units(3_000) | 128'h3C6E_F372);
    c[1].set_builder(1, 1, 0, 2, 42, 0, 31'h55);
    c[1].word[W_LEN_SEED] = 32'hAB5_0002;
    c[1].word[W_FIRST_SEQ] = 32'h100;
    env.program_stream(0, c[0]);
    if (!skip_absolute) env.program_stream(1, c[1]);
    other = new();
    other.set_rate(7000, 0, 0, 128);
    other.set_builder(1, 1, 0, 1, 46, 0, 31'h1);
    env.program_stream(2, other);
    if (dense) dense_program();
    base.commit_sched();
    key = env.safe_start_key();
    plan_start(0, key, 1000, plan);
    plan_start(2, key + 1000, 4000, plan);
    if (!skip_absolute) plan_start(1, 0, 1000, plan);
    dense_key = env.safe_start_key(4000);
    if (dense) dense_plan(dense_key, plan);
    base.expect_more(plan);
    env.start_stream(0, key);
    env.start_stream(2, key + 1000);
    if (!skip_absolute) base.start_timed(1);
    if (dense) dense_start(dense_key);
    configs[0].push_back(c[0].copy());
    configs[1].push_back(c[1].copy());
    env.wait_cycles(3000);

    for (int round = 0; round < 2 * ROUNDS; round++) begin
      int s = round % 2;
      int r = round / 2;
      int delta = 2 * r - 5;
      tb_tx_desc launching;
      longint unsigned launch_cycle;
      if (s == 1 && skip_absolute) continue;
      c[s] = c[s].copy();
      case (r)
        0: c[s].set_lengths(2, 64, 1500, c[s].word[W_LEN_SEED]);
        1: begin
          c[s].word[W_GEN_CTRL][5:4] = 3;
          c[s].word[W_BLD_CTRL][3:2] = 1;
        end
        2: begin
          c[s].word[W_GEN_CTRL][5:4] = 0;
          c[s].word[W_LEN_A] = 9216;
          c[s].word[W_SIG_OFFSET] = 30;
          c[s].word[W_BLD_CTRL][1] = 0;
        end
        3: c[s].set_lengths(2, 64, 256, c[s].word[W_LEN_SEED]);
        4: begin
          c[s].word[W_GEN_CTRL][5:4] = 1;
          c[s].word[W_LEN_STEP] = 37;
        end
        default: c[s] = configs[s][0].copy();
      endcase
      if (s == 0) begin
        // burst length, gaps: a smaller burst length ends the burst at the next frame
        int burst_lengths[ROUNDS] = '{2, 4, 1, 3, 2, 3};
        c[s].word[W_BURST_LEN] = burst_lengths[r];
        c[s].word[W_GAP] = 26000 + 4000 * r;
        c[s].word[W_BURST_GAP] = 45000 + 3000 * r;
      end else begin
        // a new period; the start time of a running stream no longer matters
        bit [127:0] period = ns_units(2_500 + 250 * r) | 128'(32'h1234_5678 * (r + 1));
        c[s].sched_ext[X_ABS_PERIOD_NS] = 32'(period >> 32);
        c[s].sched_ext[X_ABS_PERIOD_FRAC] = period[31:0];
        if (r == 3) c[s].set_start_time(c[s].start_time() + ns_units(777));
      end
      env.program_stream(s, c[s]);

      // the next launch of the stream, and the commit written to act in its cycle
      launching = null;
      foreach (env.tx_sb.expected[i])
      if (env.tx_sb.expected[i].stream == s &&
          round_up8(env.tx_sb.expected[i].key) / WORD_BYTES > vif.cyc + 16) begin
        launching = env.tx_sb.expected[i];
        break;
      end
      if (launching == null) begin
        tb_report::error($sformatf("[commit] stream %0d has no frame left", s));
        break;
      end
      launch_cycle = round_up8(launching.key) / WORD_BYTES;
      while (vif.cyc + 2 < launch_cycle + longint'(delta)) env.wait_cycles(1);
      env.regs.write(REG_CMD, CMD_STREAM_COMMIT, RESP_OKAY, 1);
      $display("[commit] stream %0d round %0d: commit in cycle %0d, frame %0d keyed for cycle %0d",
               s, r, env.bus.last_write_addr_cycle, launching.index, launch_cycle);
      env.regs.wait_commit_idle();
      env.model.mix_len = base.mix_shadow_len;
      env.model.mix_weight = base.mix_shadow_weight;
      configs[s].push_back(c[s].copy());
      switch_at[s].push_back(launching.index + 1);
      begin
        tb_tx_desc fresh[$];
        int unsigned first_index = launching.index + 1;
        plan_switches(s, configs[s], switch_at[s], fresh);
        foreach (env.tx_sb.expected[i])
        if (env.tx_sb.expected[i].stream == s && env.tx_sb.expected[i].index < first_index)
          first_index = env.tx_sb.expected[i].index;
        begin
          tb_tx_desc later[$];
          foreach (fresh[i]) if (fresh[i].index >= first_index) later.push_back(fresh[i]);
          replace_from(s, first_index, later);
        end
      end
      env.wait_cycles(3000);
    end
    if (dense) release_rounds(c[0], configs[0], switch_at[0]);
    for (int s = 0; s < NUM_TX_STREAMS; s++)
    if (started[s]) begin
      env.tx_sb.stop_stream(s);
      env.regs.stream_cmd(s, STREAM_OP_STOP);
    end
    env.wait_cycles(1500);
    for (int s = 0; s < NUM_TX_STREAMS; s++) if (started[s]) env.tx_sb.trim_stream(s);
    env.wait_cycles(500);
    base.print_sched_summary();
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra after the commits");
    env.check_port_counters();
  endtask

  // DENSE TRAFFIC AROUND THE COMMITS
  // Streams 3 to 34 in every mode, about 2 % of the port each, with configurations that the
  // commits leave alone, so their frames stay as planned while the port is busy around the
  // launches that the commits aim at. Rate streams have no remainder, which a commit restarts.
  localparam int DENSE_FIRST = 3;
  localparam int DENSE_STREAMS = 32;
  localparam longint unsigned DENSE_SPAN = 4_000_000;  // bytes of schedule time planned
  localparam int RELEASE_ROUNDS = 8;

  function longint unsigned dense_spacing(int length);
    return 50 * (8 + longint'(length));
  endfunction

  task dense_program();
    for (int i = 0; i < DENSE_STREAMS; i++) begin
      int s = DENSE_FIRST + i;
      int length = 64 + (i * 97) % 1400;
      longint unsigned spacing = dense_spacing(length);
      tb_stream_cfg c = new();
      case (i % 4)
        0: c.set_fixed_gap(length, int'(spacing) - 8 - length);
        1: c.set_rate(spacing + longint'(i), 0, 0, length);
        2: begin
          c.set_fixed_gap(length, 12 + i);
          c.word[W_GEN_CTRL][1:0] = 2;
          c.word[W_BURST_LEN] = 3;
          c.word[W_BURST_GAP] = 3 * spacing - 3 * (8 + length) - 2 * (12 + i);
        end
        default: begin
          bit [127:0] period = ns_units(3_000 + 53 * longint'(i)) | 128'(32'h9E37_79B9 * i);
          c.set_absolute(length, base.tod_now() + ns_units(40_000 + 211 * longint'(i)), period);
        end
      endcase
      c.word[W_FIRST_SEQ] = 32'(i) << 24;
      c.set_builder(1, 1, i % 2, i % 4, 46, 0, 31'(i + 1));
      env.program_stream(s, c);
    end
  endtask

  function void dense_plan(longint unsigned key, ref tb_tx_desc plan[$]);
    for (int i = 0; i < DENSE_STREAMS; i++) begin
      int s = DENSE_FIRST + i;
      tb_stream_cfg c = env.model.cfg[s];
      int count = int'(DENSE_SPAN / dense_spacing(c.len_a())) + 20;
      plan_start(s, (c.mode() == 3) ? 0 : key + 1999 * longint'(i), count, plan);
    end
  endfunction

  task dense_start(longint unsigned key);
    for (int i = 0; i < DENSE_STREAMS; i++) begin
      int s = DENSE_FIRST + i;
      if (env.model.cfg[s].mode() == 3) base.start_timed(s);
      else env.start_stream(s, key + 1999 * longint'(i));
    end
  endtask

  // COMMITS AT A RELEASE
  // Stream 0 in dense traffic, with a commit written to act within five cycles of the cycle
  // in which its next frame j may be released. Either outcome is allowed: j keeps the old
  // configuration when it was released first, or else takes the new one and follows frame
  // j-1 at the new spacing. Every round changes the fixed length, so the length of frame j
  // tells which, and the frames from j on are then expected by that outcome.
  task release_rounds(tb_stream_cfg c, tb_stream_cfg configs[$], int switch_at[$]);
    tb_release_chooser chooser = new(this);
    release_configs = configs;
    release_switch = switch_at;
    env.tx_mon.sinks.push_front(chooser);
    for (int k = 0; k < RELEASE_ROUNDS; k++) begin
      int delta = 2 * (k % 6) - 5;
      tb_tx_desc next;
      tb_tx_desc fresh[$];
      tb_tx_desc later[$];
      int trial_switch[$];
      longint unsigned release_cycle;
      int waited = 0;
      c = c.copy();
      c.word[W_GEN_CTRL][5:4] = 0;
      c.word[W_LEN_A] = 400 + 100 * (k % 4);
      c.word[W_GAP] = 27000 + 3000 * (k % 3);
      c.word[W_BURST_GAP] = 40000 + 5000 * (k % 2);
      env.program_stream(0, c);

      // the next frame of stream 0 not yet released, and the commit at its release
      next = null;
      foreach (env.tx_sb.expected[i])
      if (env.tx_sb.expected[i].stream == 0 &&
          (env.tx_sb.expected[i].key - LOOKAHEAD_BYTES) / WORD_BYTES > vif.cyc + 16) begin
        next = env.tx_sb.expected[i];
        break;
      end
      if (next == null) begin
        tb_report::error("[commit] stream 0 has no frame left for a release round");
        break;
      end
      release_cycle = (next.key - LOOKAHEAD_BYTES + WORD_BYTES - 1) / WORD_BYTES;
      while (vif.cyc + 2 < release_cycle + longint'(delta)) env.wait_cycles(1);
      env.regs.write(REG_CMD, CMD_STREAM_COMMIT, RESP_OKAY, 1);
      $display("[commit] release round %0d: commit in cycle %0d, frame %0d released from cycle %0d",
               k, env.bus.last_write_addr_cycle, next.index, release_cycle);
      env.regs.wait_commit_idle();
      env.model.mix_len = base.mix_shadow_len;
      env.model.mix_weight = base.mix_shadow_weight;

      // frame j with the old configuration until it is seen
      release_configs.push_back(c.copy());
      release_index = next.index;
      release_seq = next.seq;
      release_old_len = next.len;
      release_new_len = c.len_a();
      trial_switch = release_switch;
      trial_switch.push_back(next.index + 1);
      plan_switches(0, release_configs, trial_switch, fresh);
      foreach (fresh[i]) if (fresh[i].index > next.index) later.push_back(fresh[i]);
      replace_from(0, next.index + 1, later);
      release_pending = 1;
      while (release_pending && waited < 10000) begin
        env.wait_cycles(10);
        waited += 10;
      end
      tb_report::check(!release_pending, $sformatf(
                       "[commit] release round %0d: frame %0d of stream 0 never seen", k, next.index));
      release_pending = 0;
      env.wait_cycles(200);
    end
    $display("[commit] release rounds: %0d frames kept the old configuration, %0d took the new",
             release_taken[0], release_taken[1]);
    env.tx_mon.sinks.delete(0);
  endtask

  // Frame j of a release round: its length gives the outcome, or another frame that comes
  // where j was due with the old configuration. With the new one the frames from j on are
  // planned again before the scoreboard takes the frame.
  function void release_decide(tb_frame f);
    tb_stream_cfg c;
    tb_tx_desc fresh[$];
    tb_tx_desc later[$];
    int pos;
    bit frame_j = 0;
    bit took_new;
    if (!release_pending || f.aborted) return;
    c = release_configs[release_configs.size()-1];
    if ((f.data.size() == release_old_len || f.data.size() == release_new_len) &&
        env.model.signature_fits(c, f.data.size())) begin
      pos = env.model.signature_pos(c, f.data.size());
      frame_j = {f.data[pos+8], f.data[pos+9]} == 16'd0 &&
          {f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]} == release_seq;
    end

    // another frame where j with the old configuration was due: j was generated again
    if (frame_j) took_new = f.data.size() == release_new_len;
    else if (env.tx_sb.expected.size() != 0 && env.tx_sb.expected[0].stream == 0 &&
             env.tx_sb.expected[0].index == release_index)
      took_new = 1;
    else return;
    release_pending = 0;
    release_taken[took_new]++;
    release_switch.push_back(took_new ? release_index : release_index + 1);
    $display("[commit] frame %0d of stream 0 with the %s configuration, seen at %0d",
             release_index, took_new ? "new" : "old", f.start);
    if (!took_new) return;
    plan_switches(0, release_configs, release_switch, fresh);
    foreach (fresh[i]) if (fresh[i].index >= release_index) later.push_back(fresh[i]);
    replace_from(0, release_index, later);
  endfunction

  // A stream planned from its start through each commit
  function void plan_switches(int stream, tb_stream_cfg configs[$], int switch_at[$],
                              ref tb_tx_desc plan[$]);
    tb_sched_gen g;
    env.model.cfg[stream] = configs[0];
    g = env.model.sched_start(stream, start_key[stream], start_cycle[stream], start_index[stream]);
    env.model.cfg[stream] = configs[configs.size()-1];
    for (int part = 0; part <= switch_at.size(); part++) begin
      int limit = (part < switch_at.size()) ? switch_at[part] : 1000;
      if (part > 0) env.model.sched_recommit(g, configs[part]);
      while (g.j < limit) begin
        tb_tx_desc d = env.model.sched_next(g);
        if (d == null) break;
        plan.push_back(d);
      end
    end
  endfunction
endclass

// Hands every transmit frame to the release rounds ahead of the scoreboard.
class tb_release_chooser extends tb_frame_sink;
  tb_tests_mix test;

  function new(tb_tests_mix test);
    this.test = test;
  endfunction

  virtual function void put(tb_frame f);
    test.release_decide(f);
  endfunction
endclass
