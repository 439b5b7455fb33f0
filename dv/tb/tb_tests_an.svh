// Top-level tests of the latency histogram, the per-stream snapshot and the port histograms.
class tb_tests_an;
  tb_tests base;
  tb_env env;
  virtual tb_if vif;
  bit varying;  // a thread steps the channel delay
  bit [31:0] sent[NUM_TX_STREAMS];  // next sequence number of each stream

  function new(tb_tests base);
    this.base = base;
    env = base.env;
    vif = base.vif;
  endfunction

  task run(string name, output bit known);
    known = 1;
    case (name)
      "an_registers": test_registers();
      "an_snapshot_clear": test_snapshot_clear();
      "an_two_snapshots": test_two_snapshots();
      "an_snapshot_traffic": test_snapshot_traffic();
      "an_lat_edges": test_lat_edges();
      "an_latency_hist": test_latency_hist();
      "an_loopback_all": test_loopback_all();
      "an_port_hist": test_port_hist();
      "an_line_rate": test_line_rate();
      "an_commit_traffic": test_commit_traffic();
      "an_port_clear_traffic": test_port_clear_traffic();
      "an_lone_commands": test_lone_commands();
      "an_tx_reset_hist": test_tx_reset_hist();
      "an_rx_reset_hist": test_rx_reset_hist();
      default: known = 0;
    endcase
  endtask

  // HELPERS
  task set_edges(bit [31:0] edges[LAT_EDGES], bit commit = 1);
    foreach (edges[i]) env.regs.write(REG_AN_LAT_EDGE + 20'(4 * i), edges[i]);
    env.model.an.edge_shadow = edges;
    if (commit) begin
      env.regs.write(REG_CMD, CMD_AN_COMMIT);
      env.model.an.commit();
    end
  endtask

  // Evenly spaced edges from first_ns
  function void even_edges(int first_ns, int step_ns, output bit [31:0] edges[LAT_EDGES]);
    foreach (edges[i]) edges[i] = 32'(first_ns + step_ns * i);
  endfunction

  // Picks a new channel delay every few frames until varying is cleared
  task vary_delay(int low, int high, int every_frames);
    varying = 1;
    fork
      begin
        int unsigned next = 0;
        while (varying) begin
          if (env.tx_sb.matched >= next) begin
            env.channel.delay_columns = $urandom_range(low, high);
            next = env.tx_sb.matched + every_frames;
          end
          @(posedge vif.clk);
        end
      end
    join_none
  endtask

  // Fixed-gap frames on each stream, sequences continuing from the last burst
  task burst(int streams[$], int frames, int length, int gap);
    longint unsigned keys[$];
    int counts[$];
    longint unsigned key;
    foreach (streams[i]) begin
      tb_stream_cfg c = base.fixed_gap_cfg(length + 8 * i, gap, frames, sent[streams[i]],
                                           streams[i] % 4);
      env.program_stream(streams[i], c);
    end
    env.regs.commit_streams();
    key = env.safe_start_key();
    foreach (streams[i]) begin
      keys.push_back(key + longint'(97 * i));
      counts.push_back(frames);
    end
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) begin
      env.start_stream(streams[i], keys[i]);
      sent[streams[i]] += 32'(frames);
    end
  endtask

  task compare_snapshot(int streams[$], string label);
    $display("[snapshot] %s", label);
    foreach (streams[i]) env.compare_stream(streams[i], env.model.an.snap[streams[i]], 1);
  endtask

  // Port histograms of the last snapshot against the model, and each against its counter
  task check_port_hist(tb_port_hist rx_model, tb_port_hist tx_model, string label);
    bit [63:0] value;
    bit [63:0] tx_frames;
    bit [63:0] rx_frames;
    bit [63:0] tx_sum = 0;
    bit [63:0] rx_sum = 0;
    bit [63:0] gap_sum = 0;
    env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_TX_FRAMES), tx_frames);
    env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_RX_FRAMES), rx_frames);
    for (int i = PH_TX_SIZE; i <= PH_LAST; i++) begin
      bit [63:0] expected;
      tb_port_hist m = (i < PH_RX_SIZE) ? tx_model : rx_model;
      if (m.bin_of_index(i, expected) < 0) continue;
      env.regs.read64(REG_PORT_COUNTERS + 20'(8 * i), value);
      tb_report::check(value == expected, $sformatf(
                       "[port-hist] %s: index %0d reads %0d, model %0d", label, i, value, expected));
      if (i < PH_RX_SIZE) tx_sum += value;
      else if (i < PH_GAP) rx_sum += value;
      else gap_sum += value;
    end
    tb_report::check(tx_sum == tx_frames, $sformatf(
                     "[port-hist] %s: transmit sizes sum to %0d, TX_FRAMES %0d", label, tx_sum,
                     tx_frames));
    tb_report::check(rx_sum == rx_frames && gap_sum == rx_frames, $sformatf(
                     "[port-hist] %s: receive sizes sum to %0d and gaps to %0d, RX_FRAMES %0d",
                     label, rx_sum, gap_sum, rx_frames));
    $display("[port-hist] %s: tx sizes %p", label, tx_model.tx_size);
    $display("[port-hist] %s: rx sizes %p", label, rx_model.rx_size);
    $display("[port-hist] %s: gaps %p", label, rx_model.gap);
  endtask

  // 1. REGISTERS
  task test_registers();
    bit [31:0] data;
    bit [31:0] edges[LAT_EDGES];
    int sample_streams[4] = '{0, 1, 517, 1023};

    // reset values, shadow read-back, the reserved word
    for (int i = 0; i < LAT_EDGES; i++)
      env.regs.check_read(REG_AN_LAT_EDGE + 20'(4 * i), 0, '1, "AN_LAT_EDGE after reset");
    foreach (edges[i]) edges[i] = $urandom;
    set_edges(edges, 0);
    for (int i = 0; i < LAT_EDGES; i++)
      env.regs.check_read(REG_AN_LAT_EDGE + 20'(4 * i), edges[i], '1, "AN_LAT_EDGE shadow");
    env.regs.write(REG_AN_RESERVED, 32'hFFFF_FFFF);
    env.regs.check_read(REG_AN_RESERVED, 0, '1, "reserved word 0x107C");
    env.regs.write(REG_CMD, CMD_AN_COMMIT);
    for (int i = 0; i < LAT_EDGES; i++)
      env.regs.check_read(REG_AN_LAT_EDGE + 20'(4 * i), edges[i], '1, "AN_LAT_EDGE after commit");

    // histogram window before the first snapshot: zero, read-only
    foreach (sample_streams[k]) begin
      int stream = sample_streams[k];
      for (int w = 0; w < 32; w++)
        env.regs.check_read(HIST_BASE + 20'(stream * STREAM_STRIDE + 4 * w), 0, '1,
                            $sformatf("stream %0d histogram word %0d after reset", stream, w));
    end
    env.regs.write(HIST_BASE, 32'h1, RESP_SLVERR);
    env.regs.write(HIST_BASE + 20'h1FFFC, 32'h1, RESP_SLVERR);
    env.regs.read(HIST_BASE + 20'h2, data, RESP_SLVERR);

    // port histograms and TX_CSUM_SKIP: zero, reserved indices answer SLVERR
    env.regs.write(REG_CMD, CMD_SNAPSHOT);
    for (int i = PH_TX_SIZE; i <= PH_LAST; i++) begin
      bit [63:0] unused;
      if (env.model.an.hist.bin_of_index(i, unused) < 0 && i != PC_TX_CSUM_SKIP) begin
        env.regs.read(REG_PORT_COUNTERS + 20'(8 * i), data, RESP_SLVERR);
        env.regs.read(REG_PORT_COUNTERS + 20'(8 * i + 4), data, RESP_SLVERR);
      end else begin
        env.regs.check_read(REG_PORT_COUNTERS + 20'(8 * i), 0, '1, "port histogram bin");
        env.regs.check_read(REG_PORT_COUNTERS + 20'(8 * i + 4), 0, '1, "port histogram bin");
      end
      env.regs.write(REG_PORT_COUNTERS + 20'(8 * i), 32'h1, RESP_SLVERR);
    end

    // receive path reset: the histogram window answers SLVERR while it is held
    env.regs.write(REG_CTRL, 2);
    env.regs.read(HIST_BASE + 20'(4 * STREAM_STRIDE), data, RESP_SLVERR);
    env.regs.write(REG_CTRL, 0);
    env.regs.check_read(HIST_BASE + 20'(4 * STREAM_STRIDE + 8 * 15), 0, '1,
                        "bin 15 right after RX_RESET", 1);
    env.regs.check_read(REG_AN_LAT_EDGE + 20'(4 * 14), edges[14], '1, "AN_LAT_EDGE after RX_RESET");
  endtask

  // 2. SNAPSHOT, THEN CLEARS
  // Reads after the clears still return the snapshot, with and without traffic since
  task test_snapshot_clear();
    int all[$] = '{0, 1, 2, 3};
    bit [31:0] edges[LAT_EDGES];
    base.setup_traffic();
    even_edges(130, 20, edges);
    set_edges(edges);
    vary_delay(200, 700, 3);

    // before the first snapshot every stream reads its initial state
    compare_snapshot(all, "initial state before the first snapshot");

    burst('{0, 1}, 60, 128, 600);
    env.drain(100000);
    env.take_snapshot();
    compare_snapshot(all, "after traffic on streams 0 and 1");
    tb_report::check(env.model.an.snap[0].hist.sum() > 0, "no latency sample");

    // clears leave the snapshot
    env.regs.write(REG_CMD, CMD_RX_STATE_CLEAR);
    env.model.rx_state_clear();
    compare_snapshot(all, "after RX_STATE_CLEAR");
    env.regs.write(REG_CMD, CMD_RX_COUNT_CLEAR);
    env.model.rx_count_clear();
    compare_snapshot(all, "after RX_COUNT_CLEAR");

    // traffic on stream 0 only, stream 1 idle since the snapshot
    sent[0] = 0;
    burst('{0}, 40, 200, 500);
    env.drain(100000);
    compare_snapshot(all, "after the clears and traffic on stream 0");
    env.take_snapshot();
    compare_snapshot(all, "second snapshot");

    // a snapshot and both clears in one write take the state before the clears
    burst('{1, 2}, 30, 100, 700);
    env.drain(100000);
    env.take_snapshot(CMD_RX_STATE_CLEAR | CMD_RX_COUNT_CLEAR);
    env.model.rx_state_clear();
    env.model.rx_count_clear();
    compare_snapshot(all, "snapshot written with both clears");
    sent[1] = 0;
    burst('{1}, 20, 100, 700);
    env.drain(100000);
    compare_snapshot(all, "snapshot with both clears, traffic since");
    env.take_snapshot();
    compare_snapshot(all, "after the clears");

    // counter clear alone after a snapshot
    burst('{1}, 20, 300, 700);
    env.drain(100000);
    env.take_snapshot();
    env.regs.write(REG_CMD, CMD_RX_COUNT_CLEAR);
    env.model.rx_count_clear();
    burst('{1, 3}, 20, 300, 700);
    env.drain(100000);
    compare_snapshot(all, "RX_COUNT_CLEAR after a snapshot, traffic since");
    env.take_snapshot();
    compare_snapshot(all, "after RX_COUNT_CLEAR and traffic");

    // streams without a record since their state clear read the AN_FIRST_SEQ in force
    env.regs.write(REG_AN_FIRST_SEQ, 32'h0BAD_F00D);
    env.regs.write(REG_CMD, CMD_AN_COMMIT);
    env.model.an.commit();
    env.model.an_first_seq = 32'h0BAD_F00D;
    compare_snapshot(all, "AN_FIRST_SEQ changed after the snapshot");
    env.regs.write(REG_AN_FIRST_SEQ, 0);
    env.regs.write(REG_CMD, CMD_AN_COMMIT);
    env.model.an.commit();
    env.model.an_first_seq = 0;

    // a receive path reset puts the snapshot back to the initial state
    env.regs.write(REG_CTRL, 2);
    env.regs.write(REG_CTRL, 0);
    env.model.rx_state_clear();
    env.model.an.rx_reset(env.model.an_first_seq);
    compare_snapshot(all, "after RX_RESET");
    varying = 0;
    env.print_tx_summary();
    env.check_port_counters();
  endtask

  // 3. TWO SNAPSHOTS WITH AN IDLE STREAM BETWEEN THEM
  task test_two_snapshots();
    int both[$] = '{0, 1};
    bit [31:0] edges[LAT_EDGES];
    base.setup_traffic();
    even_edges(150, 25, edges);
    set_edges(edges);
    vary_delay(220, 700, 2);

    burst(both, 40, 100, 500);
    env.drain(100000);
    env.take_snapshot();
    compare_snapshot(both, "first snapshot");

    // both streams update, so each saves its row once
    burst(both, 40, 150, 500);
    env.drain(100000);
    compare_snapshot(both, "first snapshot, traffic since");
    env.take_snapshot();
    compare_snapshot(both, "second snapshot");

    // stream 1 idle between the second and third snapshots
    burst('{0}, 40, 150, 500);
    env.drain(100000);
    compare_snapshot(both, "second snapshot, traffic on stream 0 since");
    env.take_snapshot();
    compare_snapshot(both, "third snapshot");

    // no traffic at all between two snapshots
    env.take_snapshot();
    compare_snapshot(both, "fourth snapshot");

    // stream 0 idle this time, stream 1 updates twice across two snapshots
    burst('{1}, 30, 90, 500);
    env.drain(100000);
    env.take_snapshot();
    burst('{1}, 30, 90, 500);
    env.drain(100000);
    compare_snapshot(both, "fifth snapshot, traffic on stream 1 since");
    env.take_snapshot();
    compare_snapshot(both, "sixth snapshot");
    varying = 0;
    env.print_tx_summary();
    env.check_port_counters();
  endtask

  // Snapshots at random times until the scoreboard has seen a number of frames, some written
  // together with a clear
  // Light runs compare only every fifth snapshot in full, so many more cuts fall in the traffic.
  task snapshots_during(int watch[$], int unsigned last_frame, ref int cuts, input bit light = 0);
    while (env.tx_sb.matched < last_frame) begin
      bit [63:0] rx_frames;
      bit [63:0] tx_frames;
      tb_an_checkpoint cut;
      tb_port_hist tx_cut;
      bit [31:0] clears;
      bit [31:0] first_read;
      env.wait_cycles($urandom_range(1, light ? 20 : 100));
      clears = (cuts % 4 == 1) ? CMD_RX_COUNT_CLEAR : (cuts % 4 == 3) ? CMD_RX_STATE_CLEAR : 0;
      env.regs.write(REG_CMD, CMD_SNAPSHOT | clears);
      env.regs.read(env.regs.result_addr(watch[0], R_IN_ORDER), first_read, RESP_OKAY, 1);
      env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_RX_FRAMES), rx_frames);
      env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_TX_FRAMES), tx_frames);
      cut = env.model.an.rx_cut(rx_frames);
      if (cut == null) begin
        tb_report::error($sformatf(
                         "[snapshot] RX_FRAMES %0d matches no record count of the model", rx_frames));
        continue;
      end
      if (light && cuts % 5 != 0) begin
        if (clears != 0) env.model.clear_at_cut(cut, clears[4], clears[5]);
        cuts++;
        continue;
      end
      $display("[snapshot] cut %0d during traffic at RX_FRAMES %0d, TX_FRAMES %0d, clears 0x%0h",
               cuts, rx_frames, tx_frames, clears);
      tb_report::check(first_read == cut.streams[watch[0]].in_order[31:0], $sformatf(
                       "[snapshot] IN_ORDER read right after the SNAPSHOT response is %0d, cut %0d",
                       first_read,
                       cut.streams[watch[0]].in_order[31:0]
                       ));
      foreach (watch[i]) env.compare_stream(watch[i], cut.streams[watch[i]], 1);
      if (clears != 0)
        env.model.clear_at_cut(cut, clears[4], clears[5]);
      tx_cut = env.model.an.tx_cut(tx_frames);
      if (tx_cut == null)
        tb_report::error($sformatf(
                         "[snapshot] TX_FRAMES %0d matches no frame count of the model", tx_frames));
      else check_port_hist(cut.hist, tx_cut, $sformatf("cut %0d", cuts));
      cuts++;
    end
  endtask

  // 4. SNAPSHOTS DURING TRAFFIC
  // The snapshot holds exactly the records counted in its RX_FRAMES: find that cut in the
  // model and compare the watched streams and the port histograms with it.
  task test_snapshot_traffic();
    int watch[$] = '{0, 1, 2, 3};
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base_key;
    bit [31:0] edges[LAT_EDGES];
    int frames = 1400;
    int cuts = 0;
    base.setup_traffic();
    even_edges(140, 22, edges);
    set_edges(edges);
    vary_delay(220, 600, 5);
    for (int s = 0; s < 4; s++) begin
      tb_stream_cfg c = new();
      c.set_rate(longint'(400 + 8 * s), 0, 0, 64 + 4 * s);
      c.word[W_REPEAT] = frames;
      c.set_builder(1, 1, 0, s, 42, 0, 31'h0);
      env.program_stream(s, c);
    end
    env.regs.commit_streams();
    base_key = env.safe_start_key(1000);
    for (int s = 0; s < 4; s++) begin
      streams.push_back(s);
      keys.push_back(base_key + longint'(120 * s));
      counts.push_back(frames);
    end
    env.model.an.start_log(watch, env.model.rx_state);
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    while (env.tx_sb.matched < 100) env.wait_cycles(1);

    snapshots_during(watch, 4 * frames - 300, cuts);
    env.drain(200000);
    env.model.an.stop_log();
    foreach (watch[i]) env.check_stream_results(watch[i], 1);

    // one stream at line rate: back-to-back records of one stream in every stage
    env.model.an.start_log('{0}, env.model.rx_state);
    env.program_stream(0, base.fixed_gap_cfg(64, 12, 6000, 32'(frames), 0));
    env.regs.commit_streams();
    base_key = env.safe_start_key();
    base.expect_streams('{0}, '{base_key}, '{6000});
    env.start_stream(0, base_key);
    while (env.tx_sb.matched < 4 * frames + 100) env.wait_cycles(1);
    snapshots_during('{0}, 4 * frames + 5800, cuts, 1);
    env.drain(200000);
    varying = 0;
    env.model.an.stop_log();
    env.print_tx_summary();
    tb_report::check(cuts >= 8, $sformatf("only %0d snapshots during traffic", cuts));
    foreach (watch[i]) env.check_stream_results(watch[i], 1);
    check_port_hist(env.model.an.hist, env.model.an.hist, "after the traffic");
    env.check_port_counters();
  endtask

  // Edges switched during traffic by SNAPSHOT with AN_COMMIT: the records in the snapshot are
  // binned with the old edges and every later record with the new ones
  task test_commit_traffic();
    int watch[$] = '{0, 1, 2, 3};
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base_key;
    bit [31:0] edges[2][LAT_EDGES];
    int frames = 1200;
    int commits = 0;
    base.setup_traffic();
    even_edges(140, 22, edges[0]);
    even_edges(300, 7, edges[1]);
    set_edges(edges[0]);
    vary_delay(220, 600, 5);
    for (int s = 0; s < 4; s++) begin
      tb_stream_cfg c = new();
      c.set_rate(longint'(400 + 8 * s), 0, 0, 64 + 4 * s);
      c.word[W_REPEAT] = frames;
      c.set_builder(1, 1, 0, s, 42, 0, 31'h0);
      env.program_stream(s, c);
      streams.push_back(s);
      counts.push_back(frames);
    end
    env.regs.commit_streams();
    base_key = env.safe_start_key(1000);
    foreach (streams[s]) keys.push_back(base_key + longint'(120 * s));
    env.model.an.start_log(watch, env.model.rx_state);
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    while (env.tx_sb.matched < 100) env.wait_cycles(1);

    while (env.tx_sb.matched < 4 * frames - 200) begin
      bit [31:0] next_edges[LAT_EDGES] = edges[(commits + 1) % 2];
      bit [63:0] rx_frames;
      tb_an_checkpoint cut;
      foreach (next_edges[i]) env.regs.write(REG_AN_LAT_EDGE + 20'(4 * i), next_edges[i]);
      env.wait_cycles($urandom_range(1, 30));
      env.regs.write(REG_CMD, CMD_SNAPSHOT | CMD_AN_COMMIT);
      env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_RX_FRAMES), rx_frames);
      cut = env.model.an.rx_cut(rx_frames);
      if (cut == null) begin
        tb_report::error($sformatf(
                         "[commit] RX_FRAMES %0d matches no record count of the model", rx_frames));
        break;
      end
      env.model.an.edge_shadow = next_edges;
      env.model.an.commit();
      env.model.clear_at_cut(cut, 0, 0);
      if (commits % 4 == 0) begin
        $display("[commit] edges switched at RX_FRAMES %0d", rx_frames);
        foreach (watch[i]) env.compare_stream(watch[i], cut.streams[watch[i]], 1);
      end
      commits++;
    end
    env.drain(200000);
    varying = 0;
    env.model.an.stop_log();
    env.print_tx_summary();
    tb_report::check(commits >= 8, $sformatf("only %0d commits during traffic", commits));
    foreach (watch[i]) env.check_stream_results(watch[i], 1);
    env.check_port_counters();
  endtask

  // PORT_CLEAR written with SNAPSHOT during traffic: counters and histograms restart at the cut
  task test_port_clear_traffic();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base_key;
    int frames = 600;
    int clears = 0;
    base.setup_traffic();
    env.analyzer_config(0, 1000, 0);
    env.channel.set_rates(10, 10, 10, 20);
    env.channel.truncate_permille = 30;
    env.channel.code_error_permille = 20;
    vary_delay(220, 900, 7);
    for (int s = 0; s < 4; s++) begin
      tb_stream_cfg c = new();
      c.set_rate(longint'(4000 + 100 * s), 0, 0, 64 + 60 * s);
      c.word[W_GEN_CTRL][5:4] = 1;
      c.word[W_LEN_B] = 1200;
      c.word[W_LEN_STEP] = 37 + 10 * s;
      c.word[W_REPEAT] = frames;
      c.set_builder(1, 1, s % 2, s, 42, 0, 31'($urandom));
      env.program_stream(s, c);
      streams.push_back(s);
      counts.push_back(frames);
    end
    env.regs.commit_streams();
    base_key = env.safe_start_key(1000);
    foreach (streams[s]) keys.push_back(base_key + longint'(250 * s));
    env.model.an.start_log('{0}, env.model.rx_state);
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    while (env.tx_sb.matched < 50) env.wait_cycles(1);

    while (env.tx_sb.matched < 4 * frames - 100) begin
      bit [63:0] rx_frames;
      bit [63:0] tx_frames;
      bit [63:0] value;
      tb_an_checkpoint cut;
      tb_port_hist tx_cut;
      bit clear = (clears % 2 == 0);
      env.wait_cycles($urandom_range(1, 200));
      env.regs.write(REG_CMD, clear ? (CMD_SNAPSHOT | CMD_PORT_CLEAR) : CMD_SNAPSHOT);
      env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_RX_FRAMES), rx_frames);
      env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_TX_FRAMES), tx_frames);
      cut = env.model.an.rx_cut(rx_frames);
      tx_cut = env.model.an.tx_cut(tx_frames);
      if (cut == null || tx_cut == null) begin
        tb_report::error($sformatf(
                         "[port-clear] RX_FRAMES %0d or TX_FRAMES %0d matches no count of the model",
                         rx_frames, tx_frames));
        break;
      end
      for (int i = PC_TX_FRAMES; i <= PC_RX_UNTRACKED; i++) begin
        bit [63:0] expected = (i <= PC_TX_SIG_NOFIT) ? tx_cut.counters[i] : cut.hist.counters[i];
        tb_port_counter_e index = tb_port_counter_e'(i);
        env.regs.read64(REG_PORT_COUNTERS + 20'(8 * i), value);
        tb_report::check(value == expected, $sformatf(
                         "[port-clear] %s reads %0d at the cut, model %0d", index.name(), value,
                         expected));
      end
      check_port_hist(cut.hist, tx_cut, $sformatf("snapshot %0d", clears));
      if (clear) begin
        env.model.an.port_clear_at_cut(cut, tx_cut);
        env.model.last_second.port_clear(env.last_write_span());
      end
      clears++;
    end
    env.drain(200000);
    varying = 0;
    env.model.an.stop_log();
    env.print_tx_summary();
    tb_report::check(clears >= 6, $sformatf("only %0d snapshots during traffic", clears));
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "after the traffic");
  endtask

  // 5. LATENCIES ON THE EDGES
  // Launches on columns 25k and delays of 25m columns give latencies of exactly 16m ns.
  // The delay steps through each edge minus a column, the edge, plus a column and the middle.
  task test_lat_edges();
    bit [31:0] edges[LAT_EDGES];
    int delays[$];
    int expected_bin[$];
    int frames_per_delay = 2;
    int first_unit = 4;
    longint unsigned expected_hist[LAT_BINS];
    base.setup_traffic();
    // Columns a hair over 0.64 ns, so that 25 columns of delay are never
    // below 16 ns in the stamps. At the reset increment they are just under.
    env.regs.write(REG_TOD_INC_FRAC, 32'h8F5C_28F8);
    env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                 env.bus.last_write_resp_cycle + 16, longint'({32'd2, 32'h8F5C_28F8}), 0);
    env.channel.set_rates(0, 0, 0, 0);
    for (int i = 0; i < LAT_EDGES; i++) edges[i] = 32'(16 * (first_unit + 2 * i));
    set_edges(edges);
    delays.push_back(25 * first_unit - 25);
    for (int i = 0; i < LAT_EDGES; i++) begin
      int on_edge = 25 * (first_unit + 2 * i);
      delays.push_back(on_edge - 1);
      delays.push_back(on_edge);
      delays.push_back(on_edge + 1);
      delays.push_back(on_edge + 25);
    end
    foreach (delays[i]) begin
      int floor_ns = delays[i] * 64 / 100;
      int b = 0;
      foreach (edges[e]) if (edges[e] <= floor_ns) b++;
      expected_bin.push_back(b);
    end
    for (int pass = 0; pass < 2; pass++) begin
      tb_stream_cfg c = new();
      longint unsigned key;
      int unsigned first_frame;
      int total = frames_per_delay * delays.size();
      foreach (expected_hist[b]) expected_hist[b] = 0;
      foreach (delays[i]) expected_hist[expected_bin[i]] += frames_per_delay;
      c.set_rate(4000, 0, 0, 128);
      c.word[W_REPEAT] = total;
      c.set_builder(1, 1, 0, 0, 42, 0, 31'h0);
      env.program_stream(0, c);
      env.regs.commit_streams();
      key = (env.safe_start_key() + 199) / 200 * 200;
      base.expect_streams('{0}, '{key}, '{total});
      env.channel.delay_columns = delays[0];
      first_frame = env.tx_sb.matched;
      env.start_stream(0, key);
      for (int j = 1; j < total; j++) begin
        while (env.tx_sb.matched < first_frame + j) env.wait_cycles(1);
        env.channel.delay_columns = delays[j/frames_per_delay];
      end
      env.drain(100000);
      tb_report::check(env.channel.placed_late == 0, "the channel placed a frame late");
      tb_report::check(env.model.rx_state[0].lat_min == 40'(16 * (first_unit - 1)) << 8,
                       $sformatf("model latency at %0d columns is 0x%0h, not a whole nanosecond",
                                 delays[0], env.model.rx_state[0].lat_min));
      if (pass == 0)
        foreach (expected_hist[b])
          tb_report::check(env.model.rx_state[0].hist[b] == 40'(expected_hist[b]), $sformatf(
                           "[model] bin %0d holds %0d, the edge rule gives %0d",
                           b,
                           env.model.rx_state[0].hist[b],
                           expected_hist[b]
                           ));
      env.check_stream_results(0, 1);
      $display("[lat_edges] pass %0d bins %p", pass, env.model.rx_state[0].hist);

      // edges out of order, some repeated, on the same latencies
      for (int i = 0; i < LAT_EDGES; i++) edges[i] = 32'(16 * (first_unit + 2 * ((i * 7) % 15)));
      edges[3] = edges[4];
      set_edges(edges);
      env.regs.write(REG_CMD, CMD_RX_STATE_CLEAR);
      env.model.rx_state_clear();
    end
    env.print_tx_summary();
    env.check_port_counters();
  endtask

  // 6. LATENCY RUN OVER ALL RECEIVE STREAMS
  // The latency test with edges around the channel delay, then every bin of every stream
  task test_latency_hist();
    bit [31:0] edges[LAT_EDGES] = '{
        100, 200, 400, 600, 630, 637, 638, 639, 640, 641, 642, 643, 650, 700, 1000
    };
    set_edges(edges, 0);
    base.test_latency();
    env.bus.random_timing = 0;
    for (int s = 0; s < NUM_RX_STREAMS; s++) env.compare_bins(s, env.model.an.snap[s]);
    check_port_hist(env.model.an.hist, env.model.an.hist, "latency run");
  endtask

  // Back-to-back records of one stream at line rate, split between neighbouring bins
  task test_line_rate();
    bit [31:0] edges[LAT_EDGES] = '{
        100, 200, 250, 253, 254, 255, 256, 257, 258, 260, 300, 400, 500, 1000, 5000
    };
    set_edges(edges, 0);
    base.test_line_rate();
    $display("[line_rate] stream 0 bins %p", env.model.rx_state[0].hist);
    tb_report::check(env.model.rx_state[0].hist[6] != 0 && env.model.rx_state[0].hist[7] != 0,
                     "[model] line-rate latencies do not straddle an edge");
    check_port_hist(env.model.an.hist, env.model.an.hist, "line rate");
  endtask

  // 7. LOOPBACK OVER ALL RECEIVE STREAMS
  // 256 streams spread over 1,024 receive streams, a stepped delay and channel faults
  task test_loopback_all();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base_key;
    bit [31:0] edges[LAT_EDGES];
    int frames = 12;
    base.setup_traffic(0, 0);
    env.channel.spread_streams = 1;
    env.channel.set_rates(20, 20, 20, 10);
    env.channel.truncate_permille = 10;
    env.channel.skew_permille = 10;
    even_edges(200, 40, edges);
    set_edges(edges);
    vary_delay(300, 1200, 40);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = new();
      c.set_rate(longint'(NUM_TX_STREAMS) * 500 + longint'($urandom_range(0, 4000)),
                 $urandom_range(999), 1000, $urandom_range(64, 400));
      c.word[W_GEN_CTRL][5:4] = 1;
      c.word[W_LEN_B] = 700;
      c.word[W_LEN_STEP] = $urandom_range(1, 200);
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = 0;
      c.set_builder(1, 1, s % 2, s % 4, 42, 0, 31'($urandom));
      env.program_stream(s, c);
    end
    env.regs.commit_streams();
    base_key = env.safe_start_key(NUM_TX_STREAMS * 40);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      streams.push_back(s);
      keys.push_back(base_key + longint'($urandom_range(0, 100000)));
      counts.push_back(frames);
    end
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.drain(400000);
    varying = 0;
    env.print_tx_summary();
    $display("[channel] dropped %0d duplicated %0d reordered %0d corrupted %0d runts %0d skewed %0d",
             env.channel.dropped, env.channel.duplicated, env.channel.reordered,
             env.channel.corrupted, env.channel.truncated, env.channel.skewed);
    env.bus.random_timing = 0;
    env.take_snapshot();
    for (int s = 0; s < NUM_RX_STREAMS; s++) begin
      env.compare_stream(s, env.model.an.snap[s], s % 16 == 0);
      if (s % 16 != 0) env.compare_bins(s, env.model.an.snap[s]);
    end
    check_port_hist(env.model.an.hist, env.model.an.hist, "loopback over all streams");
    env.check_port_counters();
  endtask

  // 8. FRAME-SIZE AND GAP HISTOGRAMS
  // Plusargs give AN_MAX_LEN, the length and frame count of the line-rate stream and the shortest
  // backlog length. SIZE_EDGES replaces the stepped lengths by frames on both sides of every size
  // edge, and GAP_EDGES adds gaps on both sides of every gap edge from 20 bytes up.
  task test_port_hist();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base_key;
    tb_stream_cfg c;
    bit [63:0] value;
    int n_streams = 8;
    int frames = 40;
    int max_len;
    int line_len;
    int line_frames;
    int backlog_len;
    int unsigned sent_before;
    int unsigned late_before;
    bit [63:0] short_gaps;
    bit size_edges = $test$plusargs("SIZE_EDGES");
    bit gap_edges = $test$plusargs("GAP_EDGES");
    if (!$value$plusargs("MAX_LEN=%d", max_len)) max_len = 9000;
    if (!$value$plusargs("LINE_LEN=%d", line_len)) line_len = 64;
    if (!$value$plusargs("LINE_FRAMES=%d", line_frames)) line_frames = 2000;
    if (!$value$plusargs("BACKLOG_LEN=%d", backlog_len)) backlog_len = 64;
    base.setup_traffic(0, 0);
    env.analyzer_config(0, max_len, 0);

    // line rate at a 12-byte gap: every gap in bin 1 but that of the first frame
    env.channel.delay_columns = 400;
    env.channel.check_exact = 1;
    c = base.fixed_gap_cfg(line_len, 12, line_frames);
    env.program_stream(0, c);
    env.regs.commit_streams();
    base_key = env.safe_start_key();
    base.expect_streams('{0}, '{base_key}, '{line_frames});
    env.start_stream(0, base_key);
    env.drain(100000);
    tb_report::check(env.channel.exact_mismatches == 0,
                     "channel did not reproduce the transmit words");
    env.channel.check_exact = 0;
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "line rate");
    tb_report::check(env.model.an.hist.gap[1] == line_frames - 1 && env.model.an.hist.gap[8] == 1,
                     "[model] line-rate gaps are not all in bin 1");

    // stepped lengths from 64 to 9,216, or every size edge, with runts, code errors and
    // oversize frames
    env.channel.set_rates(10, 10, 10, 20);
    env.channel.truncate_permille   = 40;
    env.channel.code_error_permille = 20;
    if (size_edges) begin
      port_hist_size_edges(max_len);
    end else begin
      for (int s = 0; s < n_streams; s++) begin
        c = new();
        c.set_rate(longint'($urandom_range(40000, 120000)), 0, 0, $urandom_range(64, 300));
        c.word[W_GEN_CTRL][5:4] = 1;
        c.word[W_LEN_B] = 9216;
        c.word[W_LEN_STEP] = $urandom_range(150, 1600);
        c.word[W_REPEAT] = frames;
        c.word[W_FIRST_SEQ] = 0;
        c.set_builder(1, 1, s % 2, 0, 42, 0, 31'($urandom));
        env.program_stream(s, c);
      end
      env.regs.commit_streams();
      base_key = env.safe_start_key(1000);
      for (int s = 0; s < n_streams; s++) begin
        streams.push_back(s);
        keys.push_back(base_key + longint'($urandom_range(0, 20000)));
        counts.push_back(frames);
      end
      base.expect_streams(streams, keys, counts);
      foreach (streams[i]) env.start_stream(streams[i], keys[i]);
      env.drain(400000);
      env.check_port_counters();
      check_port_hist(env.model.an.hist, env.model.an.hist, "random lengths");
    end

    // gaps on both sides of every gap edge from 20 bytes up
    env.channel.set_rates(0, 0, 0, 0);
    env.channel.truncate_permille   = 0;
    env.channel.code_error_permille = 0;
    if (gap_edges) port_hist_gap_edges();

    // A backlog in the channel: frames of 8 lengths back to back, gaps of 1 to 8 bytes. The delay
    // holds about 200 frames, and those sent after it drops queue behind them.
    sent_before = env.tx_sb.matched;
    late_before = env.channel.placed_late;
    short_gaps = env.model.an.hist.gap[0];
    env.channel.delay_columns = 3000 * (backlog_len + 48) / 112;
    c = base.fixed_gap_cfg(backlog_len, 40, 400);
    c.word[W_GEN_CTRL][5:4] = 1;
    c.word[W_LEN_B] = backlog_len + 7;
    c.word[W_LEN_STEP] = 1;
    env.program_stream(0, c);
    env.program_stream(1, base.fixed_gap_cfg(128, 3000, 15, 0, 1));
    env.regs.commit_streams();
    base_key = env.safe_start_key();
    base.expect_streams('{0, 1}, '{base_key, base_key + 500}, '{400, 15});
    env.start_stream(0, base_key);
    env.start_stream(1, base_key + 500);
    while (env.tx_sb.matched < sent_before + 200) env.wait_cycles(1);
    env.channel.delay_columns = 200;
    env.drain(100000);
    tb_report::check(env.channel.placed_late - late_before > 50, "the channel built no backlog");
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "backlog");
    tb_report::check(env.model.an.hist.gap[0] > short_gaps,
                     "[model] no gap below 5 bytes in the backlog");

    // the first frame after a receive path reset has the saturated gap
    env.regs.write(REG_CTRL, 2);
    env.regs.write(REG_CTRL, 0);
    env.model.rx_state_clear();
    env.model.an.rx_reset(env.model.an_first_seq);
    env.program_stream(2, base.fixed_gap_cfg(300, 100, 20, 0, 2));
    env.regs.commit_streams();
    base_key = env.safe_start_key();
    base.expect_streams('{2}, '{base_key}, '{20});
    env.start_stream(2, base_key);
    env.drain(100000);
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "after RX_RESET");
    for (int b = 0; b < GAP_BINS; b++)
      tb_report::check(env.model.an.hist.gap[b] != 0, $sformatf("[model] gap bin %0d never hit", b));
    for (int b = 0; b < SIZE_BINS; b++)
      tb_report::check(env.model.an.hist.rx_size[b] != 0, $sformatf(
                       "[model] receive size bin %0d never hit", b));

    // PORT_CLEAR zeroes every bin
    env.regs.write(REG_CMD, CMD_PORT_CLEAR);
    foreach (env.model.counter[i]) env.model.counter[i] = 0;
    env.model.an.port_clear();
    env.model.last_second.port_clear(env.last_write_span());
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "after PORT_CLEAR");
    env.print_tx_summary();
  endtask

  // Fixed-length streams on both sides of every size edge, with AN_MAX_LEN and the transmit
  // maximum. Their gaps keep the port at about a quarter of line rate, because the expected
  // launches hold only on a port that is not overbooked. The transmit bins must take exactly the
  // programmed frames.
  task port_hist_size_edges(int max_len);
    int lengths[$];
    int tx_bins[SIZE_BINS] = '{1, 2, 2, 2, 2, 2, 4, 0, 0};  // lengths in each bin
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base_key;
    tb_stream_cfg c;
    bit [63:0] tx_before[SIZE_BINS] = env.model.an.hist.tx_size;
    bit [63:0] rx_before[SIZE_BINS] = env.model.an.hist.rx_size;
    int frames = 6;
    lengths = '{64, 65, 127, 128, 255, 256, 511, 512, 1023, 1024, 1518, 1519};
    lengths.push_back(max_len);
    lengths.push_back(max_len + 1);
    lengths.push_back(9216);
    foreach (lengths[s]) begin
      c = base.fixed_gap_cfg(lengths[s], $urandom_range(60000, 100000), frames, 0, s % 4);
      env.program_stream(s, c);
      streams.push_back(s);
      counts.push_back(frames);
    end
    env.regs.commit_streams();
    base_key = env.safe_start_key(1000);
    foreach (streams[i]) keys.push_back(base_key + longint'($urandom_range(0, 20000)));
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.drain(400000);
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "size edges");
    foreach (tx_bins[b])
      tb_report::check(env.model.an.hist.tx_size[b] - tx_before[b] == 64'(tx_bins[b] * frames),
                       $sformatf(
                       "[model] transmit size bin %0d took %0d frames, expected %0d",
                       b,
                       env.model.an.hist.tx_size[b] - tx_before[b],
                       tx_bins[b] * frames
                       ));
    tb_report::check(env.model.an.hist.rx_size[6] != rx_before[6],
                     "[model] receive size bin 6 missed");
    tb_report::check(env.model.an.hist.rx_size[8] != rx_before[8], "[model] no oversize frame");
  endtask

  // A lone stream for each gap edge from 20 bytes up. Its lengths step from 64 to 71, so that
  // its gaps spread over a few bytes on both sides of the edge.
  task port_hist_gap_edges();
    int edges[7] = '{20, 64, 256, 1024, 4096, 16384, 65535};
    int frames = 16;
    tb_stream_cfg c;
    longint unsigned base_key;
    env.channel.delay_columns = 200;
    foreach (edges[e]) begin
      c = base.fixed_gap_cfg(64, edges[e] - 1, frames, 0, e % 4);
      c.word[W_GEN_CTRL][5:4] = 1;
      c.word[W_LEN_B] = 71;
      c.word[W_LEN_STEP] = 1;
      env.program_stream(e, c);
    end
    env.regs.commit_streams();
    foreach (edges[e]) begin
      bit [63:0] below = env.model.an.hist.gap[e+1];
      bit [63:0] above = env.model.an.hist.gap[e+2];
      base_key = env.safe_start_key();
      base.expect_streams('{e}, '{base_key}, '{frames});
      env.start_stream(e, base_key);
      env.drain(100000);
      tb_report::check(
          env.model.an.hist.gap[e+1] - below >= 3 && env.model.an.hist.gap[e+2] - above >= 3,
          $sformatf("[model] gaps around the edge at %0d bytes fall on one side", edges[e]));
    end
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "gap edges");
  endtask

  // 9. LONE COMMANDS AT AN EXACT CYCLE
  // Cycle of the receive port that holds the byte after a frame's last byte
  static function longint unsigned end_cycle(tb_frame f);
    return (f.cycle * WORD_BYTES + longint'(f.column * COLUMN_BYTES) + 8 +
            longint'(f.data.size())) / WORD_BYTES;
  endfunction

  static function int bin_with(bit [31:0] edges[LAT_EDGES], bit [39:0] latency);
    int b = 0;
    foreach (edges[i]) if (edges[i] <= latency[39:8]) b++;
    return b;
  endfunction

  // The watched streams at checkpoint last when a lone command acted right after checkpoint
  // first: the logged state there, the command, then the later records again
  function void state_after(int first, int last, bit [31:0] command,
                            bit [31:0] edges[LAT_EDGES], ref tb_rx_state result[int]);
    tb_an_checkpoint cut = env.model.an.rx_log[first];
    result.delete();
    foreach (cut.streams[s]) begin
      result[s] = cut.streams[s].copy();
      if (command & CMD_RX_STATE_CLEAR) result[s].state_clear(env.model.an_first_seq);
      if (command & CMD_RX_COUNT_CLEAR) result[s].count_clear();
    end
    for (int j = first + 1; j <= last; j++) begin
      tb_frame f = env.model.an.rx_log[j].frame;
      int length = f.data.size();
      int pos = length - 4 - env.model.an_sig_offset - SIGNATURE_BYTES;
      int stream;
      bit [71:0] rx_ns8;
      bit [31:0] tx_sec;
      bit [31:0] tx_ns;
      bit [39:0] latency;
      if (length < 64 || f.code_error || f.corrupted) continue;
      if (f.data[pos+14] != 8'h56 || f.data[pos+15] != 8'h54) continue;
      stream = {f.data[pos+8], f.data[pos+9]};
      if (!result.exists(stream)) continue;
      rx_ns8 = env.model.tod.rx_stamp_ns8(f.cycle, f.column);
      tx_sec = {f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]};
      tx_ns = {f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]};
      tb_model::sequence_update(result[stream], {f.data[pos+10], f.data[pos+11], f.data[pos+12],
                                                 f.data[pos+13]});
      tb_model::latency_update(result[stream], rx_ns8, tx_sec, tx_ns);
      if (tb_an_model::latency_of(rx_ns8, tx_sec, tx_ns, latency))
        result[stream].hist[bin_with(edges, latency)]++;
    end
  endfunction

  // IN_ORDER, LOST, COUNT and the bins of a stream in the last snapshot
  task read_marks(int stream, tb_rx_state seen);
    bit [63:0] value;
    env.read_result(stream, R_IN_ORDER, 2, value);
    seen.in_order = 48'(value);
    env.read_result(stream, R_LOST, 2, value);
    seen.lost = 48'(value);
    env.read_result(stream, R_COUNT, 2, value);
    seen.count = 48'(value);
    for (int b = 0; b < LAT_BINS; b++) begin
      bit [31:0] low;
      bit [31:0] high;
      env.regs.read(HIST_BASE + 20'(stream * STREAM_STRIDE + 8 * b), low);
      env.regs.read(HIST_BASE + 20'(stream * STREAM_STRIDE + 8 * b + 4), high);
      seen.hist[b] = 40'({high, low});
    end
  endtask

  static function bit marks_equal(tb_rx_state a, tb_rx_state b);
    if (a.in_order != b.in_order || a.lost != b.lost || a.count != b.count) return 0;
    foreach (a.hist[i]) if (a.hist[i] != b.hist[i]) return 0;
    return 1;
  endfunction

  // AN_COMMIT, RX_COUNT_CLEAR and RX_STATE_CLEAR, each written alone during traffic near line
  // rate. A later SNAPSHOT names its own cut by RX_FRAMES. The lone command's cut is the one
  // record boundary whose replay gives the snapshot's counts and bins, and it must lie where
  // the command's timing allows: after every record that ended 64 cycles or more before the
  // write was accepted (its verdicts are in by then), before every record that ended after
  // the response. Edges that put every latency in bin 15 and then in bin 0 make each record
  // show on which side of an AN_COMMIT it was binned.
  task test_lone_commands();
    int watch[$] = '{0, 1, 2, 3};
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base_key;
    bit [31:0] edges[2][LAT_EDGES];
    bit [31:0] commands[8] = '{
        CMD_AN_COMMIT,
        CMD_RX_COUNT_CLEAR,
        CMD_AN_COMMIT,
        CMD_RX_STATE_CLEAR,
        CMD_AN_COMMIT,
        CMD_RX_COUNT_CLEAR,
        CMD_AN_COMMIT,
        CMD_RX_STATE_CLEAR
    };
    int frames = 5000;
    int from = 0;
    int active = 0;
    base.setup_traffic(0, 32'h10);
    for (int i = 0; i < LAT_EDGES; i++) begin
      edges[0][i] = 1;
      edges[1][i] = '1;
    end
    set_edges(edges[0]);
    vary_delay(220, 600, 5);
    for (int s = 0; s < 4; s++) begin
      tb_stream_cfg c = new();
      c.set_rate(longint'(400 + 8 * s), 0, 0, 64 + 4 * s);
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = 32'h10;
      c.set_builder(1, 1, 0, s, 42, 0, 31'h0);
      env.program_stream(s, c);
      streams.push_back(s);
      counts.push_back(frames);
    end
    env.regs.commit_streams();
    base_key = env.safe_start_key(1000);
    foreach (streams[s]) keys.push_back(base_key + longint'(120 * s));
    env.model.an.start_log(watch, env.model.rx_state);
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    while (env.tx_sb.matched < 100) env.wait_cycles(1);

    foreach (commands[round]) begin
      bit [31:0] command = commands[round];
      bit [31:0] next_edges[LAT_EDGES] = edges[1-active];
      bit [31:0] cut_edges[LAT_EDGES];
      longint unsigned accepted;
      longint unsigned answered;
      bit [63:0] rx_frames;
      tb_an_checkpoint snap;
      int last = -1;
      int found[$];
      tb_rx_state seen[int];
      if (command == CMD_AN_COMMIT) begin
        foreach (next_edges[i]) env.regs.write(REG_AN_LAT_EDGE + 20'(4 * i), next_edges[i]);
        env.model.an.edge_shadow = next_edges;
      end
      env.wait_cycles($urandom_range(1, 40));
      env.regs.write(REG_CMD, command, RESP_OKAY, 1);
      accepted = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
          env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
      answered = env.bus.last_write_resp_cycle;
      env.wait_cycles($urandom_range(100, 400));
      env.regs.write(REG_CMD, CMD_SNAPSHOT);
      env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_RX_FRAMES), rx_frames);
      snap = env.model.an.rx_cut(rx_frames);
      if (snap == null) begin
        tb_report::error($sformatf("[lone] RX_FRAMES %0d matches no record count of the model",
                                   rx_frames));
        break;
      end
      foreach (env.model.an.rx_log[i]) if (env.model.an.rx_log[i] == snap) last = i;
      foreach (watch[i]) begin
        seen[watch[i]] = new();
        read_marks(watch[i], seen[watch[i]]);
      end

      // the cut that explains the snapshot
      if (command == CMD_AN_COMMIT) cut_edges = next_edges;
      else cut_edges = edges[active];
      for (int i = from; i <= last; i++) begin
        tb_rx_state result[int];
        bit same = 1;
        state_after(i, last, command, cut_edges, result);
        foreach (watch[w]) same &= marks_equal(result[watch[w]], seen[watch[w]]);
        if (same) found.push_back(i);
      end
      if (found.size() != 1) begin
        tb_report::error($sformatf(
                         "[lone] command 0x%0h in cycles %0d to %0d: %0d cuts explain the snapshot",
                         command, accepted, answered, found.size()));
        break;
      end
      begin
        int i = found[0];
        tb_an_checkpoint cut = env.model.an.rx_log[i];
        longint unsigned before_end = (cut.frame == null) ? 0 : end_cycle(cut.frame);
        longint unsigned after_end = (i < last) ? end_cycle(env.model.an.rx_log[i+1].frame) : 0;
        $display("[lone] command 0x%0h in cycles %0d to %0d: cut at RX_FRAMES %0d", command,
                 accepted, answered, cut.rx_frames);
        $display("[lone] last record before it ended in cycle %0d, the next one in %0d",
                 before_end, after_end);
        tb_report::check(before_end <= answered, $sformatf(
                         "[lone] record ended in cycle %0d, after the response %0d, counted before",
                         before_end, answered));
        tb_report::check(i == last || after_end + 64 >= accepted, $sformatf(
                         "[lone] record ended in cycle %0d, 64 before the write %0d, counted after",
                         after_end, accepted));
        if (command == CMD_AN_COMMIT) begin
          env.model.an.commit();
          active = 1 - active;
        end
        env.model.clear_at_cut(cut, command[4], command[5]);
        begin
          tb_rx_state result[int];
          state_after(i, last, command, env.model.an.edge_active, result);
          foreach (watch[w]) env.compare_stream(watch[w], result[watch[w]], 1);
        end
      end
      from = last;
    end
    env.drain(200000);
    varying = 0;
    env.model.an.stop_log();
    env.print_tx_summary();
    foreach (watch[i]) env.check_stream_results(watch[i], 1);
    check_port_hist(env.model.an.hist, env.model.an.hist, "after the lone commands");
    env.check_port_counters();
  endtask

  // 10. TRANSMIT FRAMES CUT BY A TRANSMIT RESET
  // A frame that has started at the port when TX_RESET asserts is cut by the error word. It
  // was started, so it counts in TX_FRAMES, its length in TX_BYTES and in the size bin of its
  // length. Resets land on 1,500-byte, 9,216-byte and back-to-back 64-byte frames.
  task test_tx_reset_hist();
    int lengths[3] = '{1500, 9216, 64};
    int cut_frames = 0;
    env.loop_on = 0;
    base.setup_traffic();
    foreach (lengths[phase]) begin
      longint unsigned key;
      int unsigned aborted_before;
      env.program_stream(0, base.fixed_gap_cfg(lengths[phase], 12, 0, 32'(phase * 100000), 3));
      env.regs.commit_streams();
      key = env.safe_start_key();
      base.expect_streams('{0}, '{key}, '{20000});
      env.start_stream(0, key);
      env.wait_cycles(1800 + $urandom_range(0, 300));
      aborted_before = env.tx_mon.aborted;
      env.regs.write(REG_CTRL, 1);
      env.wait_cycles(40);
      if (env.tx_mon.aborted == aborted_before + 1) begin
        tb_tx_desc d = env.tx_sb.expected[0];
        env.model.counter[PC_TX_FRAMES]++;
        env.model.counter[PC_TX_BYTES] += d.len;
        env.model.an.tx_frame(d.len, env.tx_mon.start_cycle);
        cut_frames++;
        $display("[tx-reset] frame of %0d bytes, sequence %0d, cut by the reset", d.len, d.seq);
      end else begin
        tb_report::check(env.tx_mon.aborted == aborted_before,
                         "more than one frame cut by one reset");
        $display("[tx-reset] the reset fell between two frames");
      end
      env.tx_sb.expected = {};
      env.tx_sb.reset_port();
      env.regs.write(REG_CTRL, 0);
      env.wait_cycles(300);
      tb_report::check(env.tx_sb.unexpected == 0, "frames after TX_RESET without a start");
    end
    tb_report::check(cut_frames >= 2, $sformatf("only %0d frames cut by the resets", cut_frames));
    env.program_stream(0, base.fixed_gap_cfg(700, 50, 200, 32'h5000, 1));
    env.regs.commit_streams();
    begin
      longint unsigned key = env.safe_start_key();
      base.expect_streams('{0}, '{key}, '{200});
      env.start_stream(0, key);
    end
    env.drain(100000);
    env.print_tx_summary();
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "after the transmit resets");
  endtask

  // 11. RECEIVE RESET IN MID-TRAFFIC
  // RX_RESET lands while frames arrive. Records that ended 16 cycles or more before the write
  // was accepted are counted, records that ended after its response are not, and the ones
  // between may go either way, so RX_FRAMES of a snapshot taken while the reset is held names
  // the cut. Port counters and histograms run on from it, the analyzers restart from their
  // initial state, and the first record after the reset takes the saturated gap.
  task test_rx_reset_hist();
    int watch[$] = '{0, 1, 2};
    int streams[$] = '{0, 1, 2};
    longint unsigned keys[$];
    int counts[$] = '{700, 90, 1800};
    longint unsigned base_key;
    bit [31:0] edges[LAT_EDGES];
    tb_stream_cfg c;
    base.setup_traffic();
    even_edges(80, 30, edges);
    set_edges(edges);
    vary_delay(150, 500, 7);
    c = new();
    c.set_rate(2400, 0, 0, 64);
    c.set_lengths(2, 64, 1518, 32'h0BAD_5EED);
    c.word[W_REPEAT] = counts[0];
    c.set_builder(1, 1, 1, 0, 42, 0, 31'h11);
    env.program_stream(0, c);
    c = new();
    c.set_rate(25000, 0, 0, 9216);
    c.word[W_REPEAT] = counts[1];
    c.set_builder(1, 1, 0, 3, 42, 0, 31'h0);
    env.program_stream(1, c);
    env.program_stream(2, base.fixed_gap_cfg(64, 900, counts[2], 0, 2));
    env.regs.commit_streams();
    base_key = env.safe_start_key(1000);
    foreach (streams[s]) keys.push_back(base_key + longint'(333 * s));
    env.model.an.start_log(watch, env.model.rx_state);
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);

    for (int round = 0; round < 3; round++) begin
      longint unsigned accepted;
      longint unsigned answered;
      bit [63:0] rx_frames;
      bit [31:0] data;
      tb_an_checkpoint cut;
      longint unsigned counted_end = 0;
      longint unsigned dropped_end = 0;
      bit after = 0;
      env.wait_cycles(4000 + $urandom_range(0, 3000));
      // the second reset lands inside a 9,216-byte frame
      if (round == 1) begin
        int waited = 0;
        while (env.channel.out_data.size() < 4000 && waited < 20000) begin
          env.wait_cycles(1);
          waited++;
        end
        tb_report::check(waited < 20000, "[rx-reset] no long frame on the receive wire");
      end
      env.regs.write(REG_CTRL, 2, RESP_OKAY, 1);
      env.rx_recording = 0;
      accepted = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
          env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
      answered = env.bus.last_write_resp_cycle;
      env.regs.read(env.regs.result_addr(0, R_IN_ORDER), data, RESP_SLVERR);
      env.regs.read(HIST_BASE, data, RESP_SLVERR);
      env.regs.write(REG_CMD, CMD_SNAPSHOT);
      env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_RX_FRAMES), rx_frames);
      cut = env.model.an.rx_cut(rx_frames);
      if (cut == null) begin
        tb_report::error($sformatf("[rx-reset] RX_FRAMES %0d matches no record count of the model",
                                   rx_frames));
        break;
      end

      // last record counted and first one dropped, against the reset's timing
      foreach (env.model.an.rx_log[i]) begin
        if (env.model.an.rx_log[i].frame == null) continue;
        if (after && dropped_end == 0) dropped_end = end_cycle(env.model.an.rx_log[i].frame);
        if (!after) counted_end = end_cycle(env.model.an.rx_log[i].frame);
        if (env.model.an.rx_log[i] == cut) after = 1;
      end
      $display("[rx-reset] RX_RESET in cycles %0d to %0d: RX_FRAMES %0d", accepted, answered,
               rx_frames);
      $display("[rx-reset] last record counted ended in cycle %0d, first dropped in %0d",
               counted_end, dropped_end);
      tb_report::check(counted_end <= answered,
                       "[rx-reset] a record that ended after the reset was counted");
      tb_report::check(dropped_end == 0 || dropped_end + 16 >= accepted,
                       "[rx-reset] a record that ended 16 cycles before the reset was dropped");

      // the model goes back to the cut and applies the reset
      repeat (env.model.an.hist.rx_frames - cut.hist.rx_frames)
        env.model.last_second.drop_newest_record();
      for (int i = PC_RX_FRAMES; i <= PC_RX_UNTRACKED; i++)
        env.model.counter[i] = cut.hist.counters[i];
      env.model.an.hist.rx_size = cut.hist.rx_size;
      env.model.an.hist.gap = cut.hist.gap;
      env.model.an.hist.rx_frames = cut.hist.rx_frames;
      env.model.an.stop_log();
      env.model.rx_state_clear();
      env.model.an.rx_reset(env.model.an_first_seq);

      // the channel pauses between frames while the reset ends
      while (env.channel.out_data.size() != 0) env.wait_cycles(1);
      env.loop_on = 0;
      env.wait_cycles(20);
      env.regs.write(REG_CTRL, 0);
      env.regs.check_read(env.regs.result_addr(1, R_FILL), 64, 32'h7F,
                          "A right after RX_RESET", 1);
      env.wait_cycles(8);
      env.rx_recording = 1;
      env.loop_on = 1;
      env.model.an.start_log(watch, env.model.rx_state);
    end
    env.drain(300000);
    varying = 0;
    env.model.an.stop_log();
    env.print_tx_summary();
    foreach (watch[i]) env.check_stream_results(watch[i], 1);
    env.check_port_counters();
    check_port_hist(env.model.an.hist, env.model.an.hist, "after the receive resets");
  endtask
endclass
