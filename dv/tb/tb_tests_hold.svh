// Release holds of queued stream commands against the launch of unrelated streams.

// LAUNCH WATCH
// Frames of the main stream start at their keys, or where the port rule lets them after the
// frame before. Each restarted stream keeps its sequence up to the restart and then sends the
// frames of the last start only, from its new first key.
class tb_hold_watch extends tb_frame_sink;
  tb_model model;
  tb_stream_cfg sig_cfg;  // signature placement shared by every stream of the round
  int main_stream;
  longint unsigned main_key;  // key of frame 0
  bit [31:0] main_seq;
  longint unsigned main_spacing;
  int unsigned main_next;
  int restarted[$];
  bit [31:0] old_last[int];  // by stream, once a frame from before the restart is seen
  bit [31:0] new_seq;
  bit new_armed;  // sequence of the restart known
  bit new_keyed;  // and its first key
  longint unsigned new_key;
  int unsigned new_next[int];
  longint unsigned event_cycle;  // the last command that the test wrote
  string event_name;
  bit seen_any;
  longint unsigned latest;  // latest start that the port rule gives the next frame
  string label;
  int unsigned checked;
  int unsigned late;
  longint unsigned worst_columns;
  int unsigned round_late;
  longint unsigned round_worst;
  int unsigned round_behind;  // frames whose start the port rule puts after their key

  // frame of the main stream that enters the lookahead at the edge of the hold
  bit probe_on;
  longint unsigned probe_key;
  bit probe_seen;
  longint unsigned probe_columns;

  function new(tb_model model);
    this.model = model;
  endfunction

  function void begin_round(string what, int stream, longint unsigned key, bit [31:0] seq,
                            longint unsigned spacing, int others[$]);
    label = what;
    sig_cfg = model.cfg[stream];
    main_stream = stream;
    main_key = key;
    main_seq = seq;
    main_spacing = spacing;
    main_next = 0;
    restarted = others;
    old_last.delete();
    new_next.delete();
    foreach (others[i]) new_next[others[i]] = 0;
    new_armed = 0;
    new_keyed = 0;
    round_late = 0;
    round_worst = 0;
    round_behind = 0;
    probe_on = 0;
    probe_seen = 0;
    probe_columns = 0;
    mark(0, "start");
  endfunction

  function void mark(longint unsigned cycle, string what);
    event_cycle = cycle;
    event_name  = what;
  endfunction

  virtual function void put(tb_frame f);
    int pos;
    int stream;
    bit [31:0] seq;
    int ipg = (model.port_ipg < 8) ? 8 : model.port_ipg;
    if (f.aborted) return;
    if (sig_cfg != null && model.signature_fits(sig_cfg, f.data.size())) begin
      pos = model.signature_pos(sig_cfg, f.data.size());
      stream = int'({f.data[pos+8], f.data[pos+9]});
      seq = {f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]};
      if (stream == main_stream) check_main(f, seq);
      else if (new_next.exists(stream)) check_restarted(f, stream, seq);
    end
    seen_any = 1;
    latest   = round_up8(f.start + 8 + longint'(f.data.size()) + longint'(ipg)) & STIME_MASK;
  endfunction

  function longint unsigned allowed_start(longint unsigned key);
    longint unsigned allowed = round_up8(key) & STIME_MASK;
    if (seen_any && stime_before(allowed, latest)) allowed = latest;
    return allowed;
  endfunction

  function void check_main(tb_frame f, bit [31:0] seq);
    int unsigned j = seq - main_seq;
    longint unsigned key = (main_key + longint'(j) * main_spacing) & STIME_MASK;
    longint unsigned allowed = allowed_start(key);
    longint unsigned columns = 0;
    checked++;
    if (allowed != (round_up8(key) & STIME_MASK)) round_behind++;
    if (j != main_next)
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame %0d follows frame %0d",
                       label,
                       main_stream,
                       j,
                       longint'(main_next) - 1
                       ));
    main_next = j + 1;
    if (stime_before(f.start, key)) begin
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame %0d starts at %0d, before its key %0d",
                       label,
                       main_stream,
                       j,
                       f.start,
                       key
                       ));
    end else if (stime_before(allowed, f.start)) begin
      columns = ((f.start - allowed) & STIME_MASK) / COLUMN_BYTES;
      late++;
      round_late++;
      if (columns > worst_columns) worst_columns = columns;
      if (columns > round_worst) round_worst = columns;
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame %0d starts at %0d, %0d columns after %0d, the first legal column at or after its key %0d (keyed %0d cycles after the %s)",
                       label,
                       main_stream,
                       j,
                       f.start,
                       columns,
                       allowed,
                       key,
                       longint'(key / WORD_BYTES) - longint'(event_cycle),
                       event_name
                       ));
    end
    if (probe_on && key == probe_key) begin
      probe_seen = 1;
      probe_columns = columns;
    end
  endfunction

  function void check_restarted(tb_frame f, int stream, bit [31:0] seq);
    int unsigned index = seq - new_seq;
    longint unsigned allowed;
    if (!new_armed || index >= 32'h0008_0000) begin
      if (new_next[stream] != 0)
        tb_report::error($sformatf(
                         "[hold] %s: stream %0d seq 0x%08x from before the restart starts at %0d, after frame %0d of the restart",
                         label,
                         stream,
                         seq,
                         f.start,
                         new_next[stream] - 1
                         ));
      else if (old_last.exists(stream) && seq != old_last[stream] + 1)
        tb_report::error($sformatf(
                         "[hold] %s: stream %0d seq 0x%08x starts at %0d right after seq 0x%08x",
                         label,
                         stream,
                         seq,
                         f.start,
                         old_last[stream]
                         ));
      old_last[stream] = seq;
      return;
    end
    if (!new_keyed) begin
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame %0d of the restart starts at %0d, before the last start command was answered",
                       label,
                       stream,
                       index,
                       f.start
                       ));
      return;
    end
    if (index != new_next[stream])
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame %0d of the restart starts at %0d, expected frame %0d",
                       label,
                       stream,
                       index,
                       f.start,
                       new_next[stream]
                       ));
    new_next[stream] = index + 1;
    if (index != 0) return;
    allowed = allowed_start(new_key);
    if (stime_before(f.start, new_key) || stime_before(allowed, f.start))
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame 0 of the restart starts at %0d, expected from its key %0d to %0d",
                       label,
                       stream,
                       f.start,
                       new_key,
                       allowed
                       ));
  endfunction
endclass

class tb_tests_hold;
  tb_tests base;
  tb_env env;
  virtual tb_if vif;
  tb_hold_watch watch;

  localparam int MAIN = 5;
  localparam int SETTLE_CYCLES = 2500;  // every stream released before the commit
  localparam int AFTER_CYCLES = 5000;  // from the last start command to the stops
  localparam int GROUP_SIZE = 16;
  localparam int GROUP_STREAM = 3;  // restarted stream of group 0, and its place in the others
  localparam int EDGE_ENTRIES[4] = '{2, 1, 3, 17};  // cycles from the commit's response

  function new(tb_tests base);
    this.base = base;
    env = base.env;
    vif = base.vif;
  endfunction

  task run(string name, output bit known);
    known = 1;
    case (name)
      "sched_hold_walk": test_hold_walk();
      default: known = 0;
    endcase
  endtask

  // HELPERS
  task wait_until(longint unsigned cycle);
    while (vif.cyc < cycle) @(posedge vif.clk);
  endtask

  // First key of a start answered in cycle r
  static function longint unsigned first_key(longint unsigned start_key, longint unsigned r);
    longint unsigned lead = (r * WORD_BYTES + START_LEAD_BYTES) & STIME_MASK;
    if (start_key != 0 && !stime_before(start_key, lead)) return start_key;
    return lead;
  endfunction

  // First point at or after a schedule time on the grid of a base key and a spacing
  static function longint unsigned grid_after(longint unsigned base_key, longint unsigned spacing,
                                              longint unsigned point);
    longint unsigned distance = (point - base_key) & STIME_MASK;
    if (stime_before(point, base_key)) return base_key;
    return (base_key + (distance + spacing - 1) / spacing * spacing) & STIME_MASK;
  endfunction

  // Start whose response is taken in its first cycle, so that it gives r
  task start_at(int stream, longint unsigned start_key, output longint unsigned key);
    env.regs.set_start_key(start_key);
    env.bus.random_timing = 0;
    env.regs.stream_cmd(stream, STREAM_OP_START);
    env.bus.random_timing = 1;
    key = first_key(start_key, env.bus.last_write_resp_cycle);
  endtask

  // Frames of a restarted stream from before the first start command: those keyed past the
  // lookahead of its response were not released and must never come, the others may
  function void keep_released(int stream, longint unsigned first_response);
    tb_tx_desc kept[$];
    longint unsigned limit = ((first_response + 1) * WORD_BYTES + LOOKAHEAD_BYTES) & STIME_MASK;
    foreach (env.tx_sb.expected[i]) begin
      tb_tx_desc d = env.tx_sb.expected[i];
      if (d.stream == stream && stime_before(limit, d.key)) continue;
      kept.push_back(d);
    end
    env.tx_sb.expected = kept;
  endfunction

  task check_sent(int streams[$], string what);
    longint unsigned cutoff = env.now_stime() - 1000 * WORD_BYTES;
    int missing = 0;
    foreach (env.tx_sb.expected[i]) begin
      tb_tx_desc d = env.tx_sb.expected[i];
      if (d.droppable || !(d.stream inside {streams}) || !stime_before(d.key, cutoff)) continue;
      if (missing++ < 4)
        tb_report::error($sformatf(
                         "[hold] %s: stream %0d seq 0x%08x keyed %0d has not started",
                         what,
                         d.stream,
                         d.seq,
                         d.key
                         ));
    end
  endtask

  task stop_streams(int streams[$]);
    foreach (streams[i]) begin
      env.regs.stream_cmd(streams[i], STREAM_OP_STOP);
      env.tx_sb.stop_stream(streams[i]);
    end
    env.wait_cycles(2000);
    foreach (streams[i]) env.tx_sb.trim_stream(streams[i]);
  endtask

  // A commit never stops a stream, and a restart leaves it running
  task check_running(int streams[$], string what);
    foreach (streams[i]) begin
      bit [31:0] running;
      env.regs.read(REG_STREAM_RUNNING + 20'(4 * (streams[i] / 32)), running);
      tb_report::check(
          running[streams[i]%32], $sformatf(
          "[hold] %s: stream %0d idle after the starts of every stream", what, streams[i]));
    end
  endtask

  task check_idle(string what);
    for (int w = 0; w < NUM_TX_STREAMS / 32; w++)
      env.regs.check_read(REG_STREAM_RUNNING + 20'(4 * w), 0, '1, $sformatf(
                          "STREAM_RUNNING word %0d %s", w, what));
  endtask

  // Waits until a commit written next is answered the given number of cycles before a frame of
  // the main stream enters the lookahead. The response time of a register write is taken from
  // a rewrite of START_KEY_HI with its own value.
  task time_commit(longint unsigned restart_start_key, int entry, output longint unsigned key);
    longint unsigned issue;
    longint unsigned latency;
    longint unsigned target;
    longint unsigned earliest;
    int unsigned j;
    env.bus.random_timing = 0;
    wait_until(vif.cyc + 1);
    issue = vif.cyc;
    base.race_write(REG_START_KEY_HI, {16'd0, restart_start_key[47:32]});
    latency = env.bus.last_write_resp_cycle - issue;
    env.bus.random_timing = 1;
    earliest = (vif.cyc + latency + 8 + longint'(entry)) * WORD_BYTES + LOOKAHEAD_BYTES;
    j = int'((earliest - watch.main_key + watch.main_spacing - 1) / watch.main_spacing);
    key = (watch.main_key + longint'(j) * watch.main_spacing) & STIME_MASK;
    target = (key - 1 - LOOKAHEAD_BYTES) / WORD_BYTES + 1 - longint'(entry);
    wait_until(target - latency);
  endtask

  // 1. STARTS OF EVERY STREAM THAT WALK THE STREAMS
  // Stream 5 runs without ENABLE, so no start of every stream can act on all streams at once.
  // +WRITES=n of them are written back to back, with +COMMIT right behind a STREAM_COMMIT.
  // Every frame of stream 5 must still start at its key. Another stream has ENABLE, so each
  // of the starts restarts it: it keeps the frames released by the first response and sends
  // the frames of the last start from max(START_KEY, 32r + 28,672). With +GROUPS that stream
  // is replaced by streams 3, 19, ..., 243, one in each group of 16, so that every start walks
  // all 16 groups. Even rounds start them at the command time plus the lead, odd rounds at a
  // START_KEY between two frames of stream 5. +LONG sends 9,216-byte frames on stream 5 at
  // 60 % of the line. +EDGE times the commit so that a frame of stream 5 enters the lookahead
  // 2, 1, 3 or 17 cycles after the commit's response, next to the start of the hold, where its
  // release waits longest.
  task test_hold_walk();
    int rounds;
    int writes;
    bit with_commit = $test$plusargs("COMMIT");
    bit long_frames = $test$plusargs("LONG");
    bit groups = $test$plusargs("GROUPS");
    bit edge_timed = $test$plusargs("EDGE") && with_commit;
    int main_len = long_frames ? 9216 : 64;
    // The 16 restarted streams share one first key, so their frames go as one cluster of 1,344
    // bytes. At a START_KEY it fits between two frames of stream 5. At the lead it can fall on
    // a frame of stream 5, which then starts where the port rule puts it.
    longint unsigned spacing = long_frames ? 15360 : (groups ? 2000 : 1000);
    longint unsigned offset = long_frames ? 12288 : (groups ? 400 : 500);
    longint unsigned other_spacing = groups ? 2 * spacing : (long_frames ? 15360 : 2000);
    int main_frames = long_frames ? 120 : 1000;
    int other_frames = long_frames ? 120 : (groups ? 200 : 500);
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
    if (!$value$plusargs("WRITES=%d", writes)) writes = 3;
    env.loop_on = 0;
    base.setup_traffic();
    for (int s = 0; s < NUM_TX_STREAMS; s++) base.disable_stream(s);
    base.commit_sched();
    watch = new(env.model);
    env.tx_mon.sinks.push_front(watch);

    for (int round = 0; round < rounds; round++) begin
      int others[$];
      int other_gap;
      bit keyed = round % 2;
      bit [31:0] main_seq = 32'h0500_0000 + 32'(round << 16);
      bit [31:0] old_seq = 32'h0B00_0000 + 32'(round << 20);
      bit [31:0] new_seq = old_seq + 32'h0008_0000;
      longint unsigned main_key;
      longint unsigned other_start_key;
      longint unsigned other_key;
      longint unsigned restart_start_key;
      longint unsigned restart_key;
      longint unsigned commit_response = 0;
      longint unsigned probe_key;
      longint unsigned responses[$];
      string what = $sformatf("round %0d", round);
      string restarted;
      tb_tx_desc plan[$];
      tb_stream_cfg c;

      if (groups) begin
        for (int g = 0; g < NUM_TX_STREAMS / GROUP_SIZE; g++) begin
          others.push_back(g * GROUP_SIZE + GROUP_STREAM);
        end
      end else begin
        others.push_back(((round / 2) % 2 == 0) ? 200 : 3);
      end

      // every stream running with ENABLE
      env.program_stream(MAIN, base.fixed_gap_cfg(
                         main_len, int'(spacing) - 8 - main_len, 0, main_seq, 0));
      other_gap = int'(other_spacing) - 72;
      foreach (others[i]) begin
        env.program_stream(others[i], base.fixed_gap_cfg(64, other_gap, 0, old_seq, 1));
      end
      base.commit_sched();
      start_at(MAIN, 0, main_key);
      base.plan_frames(MAIN, main_key, main_frames, plan);
      other_start_key = env.safe_start_key(groups ? 1000 : 200);
      other_start_key = grid_after(main_key + offset, other_spacing, other_start_key);
      foreach (others[i]) begin
        start_at(others[i], other_start_key, other_key);
        base.plan_frames(others[i], other_key, other_frames, plan);
      end
      base.expect_more(plan);
      plan = {};
      watch.begin_round(what, MAIN, main_key, main_seq, spacing, others);
      env.wait_cycles(SETTLE_CYCLES);

      // ENABLE of stream 5 cleared, and a new FIRST_SEQ for the restarts
      c = env.model.cfg[MAIN].copy();
      c.word[W_GEN_CTRL][8] = 0;
      env.program_stream(MAIN, c);
      if (with_commit) begin
        base.commit_sched();
        watch.mark(env.bus.last_write_resp_cycle, "commit that clears ENABLE");
        program_new_seq(others, new_seq);
      end else begin
        program_new_seq(others, new_seq);
        base.commit_sched();
        watch.mark(env.bus.last_write_resp_cycle, "commit that clears ENABLE");
      end
      restart_start_key = keyed ?
          grid_after(main_key + offset, other_spacing, env.safe_start_key(3000)) : 0;
      env.regs.set_start_key(restart_start_key);
      if (edge_timed) time_commit(restart_start_key, EDGE_ENTRIES[round%4], probe_key);
      else env.wait_cycles($urandom_range(40));

      // the commands, back to back
      foreach (others[i]) env.tx_sb.stop_stream(others[i]);
      watch.new_seq = new_seq;
      watch.new_armed = 1;
      env.bus.random_timing = 0;
      if (with_commit) begin
        base.race_commit(commit_response);
        watch.mark(commit_response, "commit right before the starts");
      end
      for (int i = 0; i < writes; i++) begin
        base.race_write(REG_STREAM_CMD, {15'd0, 1'b1, 6'd0, 2'(STREAM_OP_START), 8'd0});
        responses.push_back(env.bus.last_write_resp_cycle);
      end
      env.bus.random_timing = 1;
      if (!with_commit) watch.mark(responses[0], "first start of every stream");
      if (edge_timed) begin
        watch.probe_key = probe_key;
        watch.probe_on  = 1;
      end

      // the restart of the last start, after the frames released by the first response
      restart_key = first_key(restart_start_key, responses[$]);
      foreach (others[i]) begin
        keep_released(others[i], responses[0]);
        base.plan_frames(others[i], restart_key, other_frames, plan);
      end
      base.expect_more(plan);
      plan = {};
      watch.new_key = restart_key;
      watch.new_keyed = 1;
      restarted = (others.size() == 1) ? $sformatf("stream %0d", others[0]) :
          $sformatf("streams %0d to %0d", others[0], others[$]);
      $display(
          "[hold] %s: stream %0d keyed from %0d, %s restarted at %0d%s, %0d starts of every stream answered in cycles %0d to %0d",
          what, MAIN, main_key, restarted, restart_key, keyed ? " (START_KEY)" : "", writes,
          responses[0], responses[$]);
      if (with_commit) begin
        string offsets = "";
        foreach (responses[i]) begin
          offsets = {offsets, $sformatf(" %0d", responses[i] - commit_response)};
        end
        $display("[hold] %s: commit answered in cycle %0d, the starts%s cycles later", what,
                 commit_response, offsets);
      end
      if (edge_timed) begin
        longint entry = longint'((probe_key - 1 - LOOKAHEAD_BYTES) / WORD_BYTES + 1);
        longint keyed_at = longint'(probe_key / WORD_BYTES);
        $display(
            "[hold] %s: probe frame of stream %0d keyed at %0d, %0d cycles after the commit's response r, enters the lookahead in cycle r + %0d",
            what, MAIN, probe_key, keyed_at - longint'(commit_response),
            entry - longint'(commit_response));
      end

      check_running({MAIN, others}, what);

      // every frame keyed well before now has left, then every stream stopped
      wait_until(responses[$] + AFTER_CYCLES);
      wait_until(restart_key / WORD_BYTES + 1500);
      check_sent({MAIN, others}, what);
      stop_streams({MAIN, others});
      foreach (others[i]) begin
        tb_report::check(watch.new_next[others[i]] != 0, $sformatf(
                         "[hold] %s: stream %0d sent no frame after its restart", what, others[i]));
      end
      $display(
          "[hold] %s: %0d frames of stream %0d late, latest by %0d columns, %0d behind another frame",
          what, watch.round_late, MAIN, watch.round_worst, watch.round_behind);
      if (edge_timed) begin
        tb_report::check(watch.probe_seen, $sformatf(
                         "[hold] %s: probe frame of stream %0d never started", what, MAIN));
        $display("[hold] %s: probe frame of stream %0d %0d columns late", what, MAIN,
                 watch.probe_columns);
      end
      env.regs.wait_commit_idle();
      foreach (others[i]) base.disable_stream(others[i]);
      check_idle($sformatf("after %s", what));
      env.check_port_counters();
    end

    base.print_sched_summary();
    $display("[hold] stream %0d: %0d frames checked, %0d late, latest by %0d columns", MAIN,
             watch.checked, watch.late, watch.worst_columns);
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
  endtask

  task program_new_seq(int streams[$], bit [31:0] new_seq);
    foreach (streams[i]) begin
      tb_stream_cfg c = env.model.cfg[streams[i]].copy();
      c.word[W_FIRST_SEQ] = new_seq;
      env.program_stream(streams[i], c);
    end
  endtask
endclass
