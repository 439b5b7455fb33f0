// Top-level tests of the receive side and the port counters, selected by +TEST=name.
class tb_tests_rx;
  tb_tests base;
  tb_tests_an an_tests;
  tb_env env;
  virtual tb_if vif;
  bit [31:0] next_seq;  // next sequence number of stream 0

  function new(tb_tests base);
    this.base = base;
    an_tests = new(base);
    env = base.env;
    vif = base.vif;
  endfunction

  task run(string name, output bit known);
    known = 1;
    case (name)
      "rx_lone_clear": test_lone_clear();
      "tx_cut_hist": test_tx_cut_hist();
      "rx_reset_hist": test_rx_reset_hist();
      "pstat_last_second_tod": test_last_second_tod();
      default: known = 0;
    endcase
  endtask

  // HELPERS
  // Starts stream 0 for frames frames, its sequence numbers following the last run
  task send(int length, int gap, int frames);
    longint unsigned key;
    env.program_stream(0, base.fixed_gap_cfg(length, gap, frames, next_seq, 0));
    env.regs.commit_streams();
    key = env.safe_start_key();
    // a stream without a repeat count is planned far past where the tests stop it
    base.expect_streams('{0}, '{key}, '{(frames == 0) ? 20000 : frames});
    env.start_stream(0, key);
    next_seq += 32'(frames);
  endtask

  // Stops stream 0; frames not released by then are never sent
  task stop_stream(int settle_cycles = 3000);
    tb_tx_desc kept[$];
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.tx_sb.stop_stream(0);
    env.wait_cycles(settle_cycles);
    foreach (env.tx_sb.expected[i])
      if (!env.tx_sb.expected[i].droppable) kept.push_back(env.tx_sb.expected[i]);
    env.tx_sb.expected = kept;
  endtask

  task read_counter(int index, output bit [63:0] value);
    env.regs.read64(REG_PORT_COUNTERS + 20'(8 * index), value);
  endtask

  // Sum of the receive size bins and of the gap bins of the last snapshot
  task read_rx_bin_sums(output bit [63:0] sizes, output bit [63:0] gaps);
    sizes = 0;
    gaps  = 0;
    for (int b = 0; b < SIZE_BINS; b++) begin
      bit [63:0] value;
      read_counter(PH_RX_SIZE + b, value);
      sizes += value;
    end
    for (int b = 0; b < GAP_BINS; b++) begin
      bit [63:0] value;
      read_counter(PH_GAP + b, value);
      gaps += value;
    end
  endtask

  // The whole port and stream 0 against the model, every bin included
  task check_all(string label);
    env.check_port_counters();
    an_tests.check_port_hist(env.model.an.hist, env.model.an.hist, label);
    env.check_stream_results(0, 1);
  endtask

  // 1. A LONE CLEAR AT AN EXACT CYCLE
  // PORT_CLEAR and an analyzer clear written together meet a record at one cycle from two
  // sides: the port counts a record of that cycle after its clear, the analyzers before
  // theirs. A later SNAPSHOT therefore shows RX_FRAMES one above the analyzer's count exactly
  // when a record was accepted in the cycle of the write, and equal otherwise. The receive
  // histograms follow RX_FRAMES. Clears are written at random cycles of a line-rate stream,
  // so both outcomes must occur.
  task test_lone_clear();
    int trials = 40;
    int on_record = 0;
    int between = 0;
    next_seq = 0;
    env.set_port_ipg(12);
    base.setup_traffic();
    send(64, 12, 20000);
    while (env.tx_sb.matched < 100) env.wait_cycles(1);

    for (int trial = 0; trial < trials; trial++) begin
      bit [31:0] clear = (trial % 2 == 0) ? CMD_RX_COUNT_CLEAR : CMD_RX_STATE_CLEAR;
      bit [63:0] rx_frames;
      bit [63:0] in_order;
      bit [63:0] count;
      bit [63:0] sizes;
      bit [63:0] gaps;
      longint signed difference;
      env.wait_cycles($urandom_range(20, 200));
      env.regs.write(REG_CMD, CMD_PORT_CLEAR | clear);
      env.wait_cycles($urandom_range(100, 400));
      env.regs.write(REG_CMD, CMD_SNAPSHOT);
      read_counter(PC_RX_FRAMES, rx_frames);
      env.read_result(0, R_IN_ORDER, 2, in_order);
      env.read_result(0, R_COUNT, 2, count);
      read_rx_bin_sums(sizes, gaps);
      difference = longint'(rx_frames) - longint'(in_order[47:0]);
      if (difference == 1) on_record++;
      if (difference == 0) between++;
      tb_report::check(difference == 0 || difference == 1, $sformatf(
                       "[lone-clear] trial %0d: RX_FRAMES %0d, IN_ORDER %0d after the clears",
                       trial,
                       rx_frames,
                       in_order[47:0]
                       ));
      tb_report::check(count[47:0] == in_order[47:0], $sformatf(
                       "[lone-clear] trial %0d: latency COUNT %0d, IN_ORDER %0d",
                       trial,
                       count[47:0],
                       in_order[47:0]
                       ));
      tb_report::check(sizes == rx_frames && gaps == rx_frames, $sformatf(
                       "[lone-clear] trial %0d: size bins sum to %0d, gap bins to %0d, RX_FRAMES %0d",
                       trial,
                       sizes,
                       gaps,
                       rx_frames
                       ));
    end
    $display("[lone-clear] %0d of %0d clears met a record in their cycle, %0d fell between records",
             on_record, trials, between);
    tb_report::check(on_record != 0 && between != 0,
                     "[lone-clear] the clears did not reach both sides of a record");

    // the engine and the model restart together from a quiet clear
    stop_stream();
    while (env.channel.busy()) env.wait_cycles(1);
    env.wait_cycles(200);
    env.regs.write(REG_CMD, CMD_PORT_CLEAR | CMD_RX_STATE_CLEAR);
    foreach (env.model.counter[i]) env.model.counter[i] = 0;
    env.model.an.port_clear();
    env.model.last_second.port_clear(env.last_write_span());
    env.model.rx_state_clear();
    next_seq = 0;
    send(64, 12, 2000);
    env.drain(100000);
    env.print_tx_summary();
    check_all("after the clears");
  endtask

  // 2. TRANSMIT FRAMES CUT BY A RESET OR MET BY A STOP
  // A frame cut by TX_RESET was started, so it counts in TX_FRAMES, its full length in
  // TX_BYTES and in the size bin of that length. Lengths sit on both sides of the bin edges.
  // A stop removes only frames not yet released, so a frame on the wire at the stop is sent
  // whole and binned by its length.
  task test_tx_cut_hist();
    int lengths[6] = '{127, 128, 1518, 1519, 9216, 65};
    int stop_lengths[2] = '{9216, 1519};
    env.loop_on = 0;
    next_seq = 0;
    base.setup_traffic();
    foreach (lengths[phase]) begin
      int length = lengths[phase];
      bit cut = 0;
      for (int attempt = 0; attempt < 8 && !cut; attempt++) begin
        int unsigned aborted_before;
        send(length, 12, 0);
        // the reset is written while a frame is on the wire, from a quarter of it on
        while (!(env.tx_mon.state == tb_tx_monitor::DATA && env.tx_mon.buffer.size() >= length / 4))
        env.wait_cycles(1);
        aborted_before = env.tx_mon.aborted;
        env.regs.write(REG_CTRL, 1, RESP_OKAY, 1);
        env.wait_cycles(40);
        if (env.tx_mon.aborted == aborted_before + 1) begin
          tb_tx_desc d = env.tx_sb.expected[0];
          env.model.counter[PC_TX_FRAMES]++;
          env.model.counter[PC_TX_BYTES] += d.len;
          env.model.an.tx_frame(d.len, env.tx_mon.start_cycle);
          cut = 1;
          $display("[tx-cut] frame of %0d bytes, sequence %0d, cut by the reset", d.len, d.seq);
        end else begin
          tb_report::check(env.tx_mon.aborted == aborted_before,
                           "[tx-cut] more than one frame cut by one reset");
          $display("[tx-cut] the reset fell between two frames of %0d bytes", length);
        end
        env.tx_sb.expected = {};
        env.tx_sb.reset_port();
        env.regs.write(REG_CTRL, 0);
        env.wait_cycles(20);
      end
      tb_report::check(cut, $sformatf("[tx-cut] no frame of %0d bytes was cut", length));
      env.check_port_counters();
      an_tests.check_port_hist(env.model.an.hist, env.model.an.hist, $sformatf(
                               "reset in a frame of %0d bytes", length));
    end

    foreach (stop_lengths[phase]) begin
      int length = stop_lengths[phase];
      int unsigned aborted_before = env.tx_mon.aborted;
      int unsigned matched_before = env.tx_sb.matched;
      send(length, 12, 0);
      while (env.tx_sb.matched < matched_before + 3) env.wait_cycles(1);
      while (!(env.tx_mon.state == tb_tx_monitor::DATA && env.tx_mon.buffer.size() >= length / 3))
      env.wait_cycles(1);
      stop_stream(length / 8 + 3000);
      tb_report::check(env.tx_mon.aborted == aborted_before, $sformatf(
                       "[tx-cut] a frame of %0d bytes was cut by a stop", length));
      tb_report::check(env.tx_mon.state == tb_tx_monitor::HUNT, $sformatf(
                       "[tx-cut] frames of %0d bytes still leave long after the stop", length));
      tb_report::check(env.tx_sb.expected.size() == 0, $sformatf(
                       "[tx-cut] %0d released frames of %0d bytes never left after the stop",
                       env.tx_sb.expected.size(),
                       length
                       ));
      $display("[tx-cut] stop in a frame of %0d bytes: %0d frames sent", length, env.tx_sb.matched);
      env.check_port_counters();
      an_tests.check_port_hist(env.model.an.hist, env.model.an.hist, $sformatf(
                               "stop in a frame of %0d bytes", length));
    end
    env.print_tx_summary();
  endtask

  // 3. RECEIVE RESET WITH THE HISTOGRAMS CHECKED AFTER IT
  // RX_RESET between frames and inside a 9,216-byte frame. The port counters and histograms
  // run on through it and the frame cut by it counts nowhere. While it is held the latency
  // histogram window answers SLVERR, in the first cycle after it the bins read the initial
  // snapshot, and the first record after it takes the saturated gap.
  task test_rx_reset_hist();
    bit [31:0] edges[LAT_EDGES];
    next_seq = 0;
    base.setup_traffic();
    an_tests.even_edges(100, 40, edges);
    an_tests.set_edges(edges);
    env.channel.delay_columns = 250;
    for (int round = 0; round < 3; round++) begin
      bit [31:0] data;
      bit [63:0] saturated_before;
      bit [63:0] saturated_after;
      bit [63:0] rx_frames;
      bit in_frame = (round == 2);

      // stepped lengths from 64 to 1,600 bytes
      begin
        tb_stream_cfg c = base.fixed_gap_cfg(64, 40, 300, next_seq, 0);
        longint unsigned key;
        c.word[W_GEN_CTRL][5:4] = 1;
        c.word[W_LEN_B] = 1600;
        c.word[W_LEN_STEP] = 97;
        env.program_stream(0, c);
        env.regs.commit_streams();
        key = env.safe_start_key();
        base.expect_streams('{0}, '{key}, '{300});
        env.start_stream(0, key);
        next_seq += 300;
      end
      env.drain(200000);
      while (env.channel.busy()) env.wait_cycles(1);
      env.wait_cycles(100);
      env.regs.write(REG_CMD, CMD_SNAPSHOT);
      read_counter(PH_GAP + GAP_BINS - 1, saturated_before);

      // long frames that the reset will cut and drop are never the model's records
      if (in_frame) begin
        env.rx_recording = 0;
        send(9216, 100, 4);
        while (env.channel.out_data.size() == 0 || env.channel.out_data.size() > 8000)
        env.wait_cycles(1);
      end

      // the reset, with the windows closed while it is held and the port counters running
      env.regs.write(REG_CTRL, 2, RESP_OKAY, 1);
      env.rx_recording = 0;
      env.regs.read(HIST_BASE, data, RESP_SLVERR);
      env.regs.read(RESULTS_BASE, data, RESP_SLVERR);
      env.regs.write(REG_CMD, CMD_SNAPSHOT);
      read_counter(PC_RX_FRAMES, rx_frames);
      tb_report::check(rx_frames == env.model.counter[PC_RX_FRAMES], $sformatf(
                       "[rx-reset] round %0d: RX_FRAMES during the reset %0d, model %0d",
                       round,
                       rx_frames,
                       env.model.counter[PC_RX_FRAMES]
                       ));
      while (env.channel.busy()) env.wait_cycles(1);
      env.wait_cycles(20);
      env.regs.write(REG_CTRL, 0);
      env.regs.check_read(HIST_BASE + 20'(8 * 15), 0, '1,
                          "latency bin 15 of stream 0 in the first cycle after RX_RESET", 1);
      env.model.rx_state_clear();
      env.model.an.rx_reset(env.model.an_first_seq);
      env.rx_recording = 1;

      // the first record after the reset is in the saturated gap bin
      send(200, 30, 20);
      env.drain(100000);
      env.regs.write(REG_CMD, CMD_SNAPSHOT);
      read_counter(PH_GAP + GAP_BINS - 1, saturated_after);
      tb_report::check(saturated_after == saturated_before + 1, $sformatf(
                       "[rx-reset] round %0d: saturated gap bin went from %0d to %0d",
                       round,
                       saturated_before,
                       saturated_after
                       ));
      check_all($sformatf("after RX_RESET %0d", round));
    end
    env.print_tx_summary();
  endtask

  // 4. LAST-SECOND COUNTERS ACROSS A SET AND A STEP
  // Each phase runs traffic while a ToD command lands in it. A SET or STEP that changes the
  // seconds is a second tick and latches the counts since the tick before, and one that
  // keeps them leaves the latched values alone. PORT_CLEAR zeroes them and restarts the
  // running second.
  typedef struct {
    bit [31:0] command;
    longint signed sec;
    longint signed ns;
    bit clear_first;
  } tod_phase_t;

  task test_last_second_tod();
    tod_phase_t phases[5] = '{
        '{TOD_CMD_SET, 5, 999_992_000, 0},  // to 5 s, the 6 s tick 8 us later
        '{TOD_CMD_SET, 6, 400_000_000, 0},  // within the same second: no tick
        '{TOD_CMD_STEP, -1, 0, 0},  // back to 5 s
        '{TOD_CMD_STEP, 2, 0, 0},  // on to 7 s
        '{TOD_CMD_SET, 9, 999_995_000, 1}  // after a PORT_CLEAR: to 9 s, the 10 s tick 5 us later
    };
    bit [63:0] latched[4];
    next_seq = 0;
    env.channel.delay_columns = 200;
    base.setup_traffic();
    foreach (phases[p]) begin
      bit [63:0] value[4];
      longint unsigned low[4];
      longint unsigned high[4];
      int unsigned matched_before;
      if (phases[p].clear_first) begin
        env.regs.write(REG_CMD, CMD_PORT_CLEAR);
        foreach (env.model.counter[i]) env.model.counter[i] = 0;
        env.model.an.port_clear();
        env.model.last_second.port_clear(env.last_write_span());
        env.check_port_counters();
      end

      // the command lands among frames, so their stamps place it exactly
      matched_before = env.tx_sb.matched;
      send(64, 300, 1000);
      while (env.tx_sb.matched < matched_before + 200) env.wait_cycles(1);
      if (phases[p].command == TOD_CMD_SET) begin
        env.regs.write(REG_TOD_SET_SEC, 32'(phases[p].sec));
        env.regs.write(REG_TOD_SET_NS, 32'(phases[p].ns));
        base.tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, phases[p].sec, phases[p].ns);
      end else begin
        env.regs.write(REG_TOD_STEP_SEC, 32'(phases[p].sec));
        env.regs.write(REG_TOD_STEP_NS, 32'(phases[p].ns));
        base.tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, phases[p].sec, phases[p].ns);
      end
      // placed by the first transmit stamp after it, then checked by a read
      for (int waited = 0; waited < 400 && env.tod.pending; waited++) env.wait_cycles(1);
      base.check_tod_reads();
      tb_report::check(!env.tod.pending, $sformatf("[last-second] phase %0d: command not placed", p
                       ));
      env.drain(100000);
      env.print_tx_summary();
      env.check_port_counters();
      for (int i = 0; i < 4; i++) read_counter(PC_TX_FRAMES_LAST_SEC + i, value[i]);
      void'(env.model.last_second.expected(env.tod, env.last_write_span(), low, high));
      $display(
          "[last-second] phase %0d: %0d and %0d frames latched, model %0d to %0d and %0d to %0d",
          p, value[0], value[2], low[0], high[0], low[2], high[2]);

      // the values the stimulus must give, independent of the model's ranges
      if (p == 1)
        foreach (value[i])
        tb_report::check(value[i] == latched[i], $sformatf(
                         "[last-second] a SET within the second changed counter %0d from %0d to %0d",
                         PC_TX_FRAMES_LAST_SEC + i,
                         latched[i],
                         value[i]
                         ));
      tb_report::check(high[0] != 0 && high[2] != 0, $sformatf(
                       "[last-second] phase %0d latched no traffic in the model", p));
      latched = value;
    end
  endtask
endclass
