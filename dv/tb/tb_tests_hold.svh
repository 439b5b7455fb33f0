// Release holds of queued stream commands against the launch of unrelated streams.

// LAUNCH WATCH
// Frames of the main stream start at their keys, or where the port rule lets them after the
// frame before. The restarted stream keeps its sequence up to the restart and then sends the
// frames of the last start only, from its new first key.
class tb_hold_watch extends tb_frame_sink;
  tb_model model;
  tb_stream_cfg sig_cfg;  // signature placement shared by both streams
  int main_stream;
  longint unsigned main_key;  // key of frame 0
  bit [31:0] main_seq;
  longint unsigned main_spacing;
  int unsigned main_next;
  int restarted;
  bit [31:0] old_last;
  bit old_any;
  bit [31:0] new_seq;
  bit new_armed;  // sequence of the restart known
  bit new_keyed;  // and its first key
  longint unsigned new_key;
  int unsigned new_next;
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

  function new(tb_model model);
    this.model = model;
  endfunction

  function void begin_round(string what, int stream, longint unsigned key, bit [31:0] seq,
                            longint unsigned spacing, int other);
    label = what;
    sig_cfg = model.cfg[stream];
    main_stream = stream;
    main_key = key;
    main_seq = seq;
    main_spacing = spacing;
    main_next = 0;
    restarted = other;
    old_any = 0;
    new_armed = 0;
    new_keyed = 0;
    new_next = 0;
    round_late = 0;
    round_worst = 0;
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
      else if (stream == restarted) check_restarted(f, seq);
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
    longint unsigned columns;
    checked++;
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
  endfunction

  function void check_restarted(tb_frame f, bit [31:0] seq);
    int unsigned index = seq - new_seq;
    longint unsigned allowed;
    if (!new_armed || index >= 32'h0008_0000) begin
      if (new_next != 0)
        tb_report::error($sformatf(
                         "[hold] %s: stream %0d seq 0x%08x from before the restart starts at %0d, after frame %0d of the restart",
                         label,
                         restarted,
                         seq,
                         f.start,
                         new_next - 1
                         ));
      else if (old_any && seq != old_last + 1)
        tb_report::error($sformatf(
                         "[hold] %s: stream %0d seq 0x%08x starts at %0d right after seq 0x%08x",
                         label,
                         restarted,
                         seq,
                         f.start,
                         old_last
                         ));
      old_last = seq;
      old_any  = 1;
      return;
    end
    if (!new_keyed) begin
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame %0d of the restart starts at %0d, before the last start command was answered",
                       label,
                       restarted,
                       index,
                       f.start
                       ));
      return;
    end
    if (index != new_next)
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame %0d of the restart starts at %0d, expected frame %0d",
                       label,
                       restarted,
                       index,
                       f.start,
                       new_next
                       ));
    new_next = index + 1;
    if (index != 0) return;
    allowed = allowed_start(new_key);
    if (stime_before(f.start, new_key) || stime_before(allowed, f.start))
      tb_report::error($sformatf(
                       "[hold] %s: stream %0d frame 0 of the restart starts at %0d, expected from its key %0d to %0d",
                       label,
                       restarted,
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
  localparam int SETTLE_CYCLES = 2500;  // both streams released before the commit
  localparam int AFTER_CYCLES = 5000;  // from the last start command to the stops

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

  // Frames of the restarted stream from before the first start command: those keyed past the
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

  // 1. STARTS OF EVERY STREAM THAT WALK THE STREAMS
  // Stream 5 runs without ENABLE, so each start of every stream goes through the 256 streams
  // one per cycle. +WRITES=n of them are written back to back, with +COMMIT right behind a
  // STREAM_COMMIT. Every frame of stream 5 must still start at its key. The other stream has
  // ENABLE, so each of the starts restarts it: it keeps the frames released by the first
  // response and sends the frames of the last start from max(START_KEY, 32r + 28,672).
  // Even rounds start it at the command time plus the lead, odd rounds at a START_KEY between
  // two frames of stream 5. +LONG sends 9,216-byte frames on stream 5 at 60 % of the line.
  task test_hold_walk();
    int rounds;
    int writes;
    bit with_commit = $test$plusargs("COMMIT");
    bit long_frames = $test$plusargs("LONG");
    int main_len = long_frames ? 9216 : 64;
    longint unsigned spacing = long_frames ? 15360 : 1000;
    longint unsigned offset = long_frames ? 12288 : 500;  // other stream from stream 5's keys
    longint unsigned other_spacing = long_frames ? 15360 : 2000;
    int main_frames = long_frames ? 120 : 1000;
    int other_frames = long_frames ? 120 : 500;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
    if (!$value$plusargs("WRITES=%d", writes)) writes = 3;
    env.loop_on = 0;
    base.setup_traffic();
    for (int s = 0; s < NUM_TX_STREAMS; s++) base.disable_stream(s);
    base.commit_sched();
    watch = new(env.model);
    env.tx_mon.sinks.push_front(watch);

    for (int round = 0; round < rounds; round++) begin
      int other = ((round / 2) % 2 == 0) ? 200 : 3;
      bit keyed = round % 2;
      bit [31:0] main_seq = 32'h0500_0000 + 32'(round << 16);
      bit [31:0] old_seq = 32'h0B00_0000 + 32'(round << 20);
      bit [31:0] new_seq = old_seq + 32'h0008_0000;
      longint unsigned main_key;
      longint unsigned other_key;
      longint unsigned restart_start_key;
      longint unsigned restart_key;
      longint unsigned commit_response = 0;
      longint unsigned responses[$];
      string what = $sformatf("round %0d", round);
      tb_tx_desc plan[$];
      tb_stream_cfg c;

      // both streams running with ENABLE
      env.program_stream(MAIN, base.fixed_gap_cfg(
                         main_len, int'(spacing) - 8 - main_len, 0, main_seq, 0));
      env.program_stream(other, base.fixed_gap_cfg(64, int'(other_spacing) - 72, 0, old_seq, 1));
      base.commit_sched();
      start_at(MAIN, 0, main_key);
      base.plan_frames(MAIN, main_key, main_frames, plan);
      start_at(other, grid_after(main_key + offset, other_spacing, env.safe_start_key(200)),
               other_key);
      base.plan_frames(other, other_key, other_frames, plan);
      base.expect_more(plan);
      plan = {};
      watch.begin_round(what, MAIN, main_key, main_seq, spacing, other);
      env.wait_cycles(SETTLE_CYCLES);

      // ENABLE of stream 5 cleared, and a new FIRST_SEQ for the restarts
      c = env.model.cfg[MAIN].copy();
      c.word[W_GEN_CTRL][8] = 0;
      env.program_stream(MAIN, c);
      c = env.model.cfg[other].copy();
      c.word[W_FIRST_SEQ] = new_seq;
      if (with_commit) begin
        base.commit_sched();
        watch.mark(env.bus.last_write_resp_cycle, "commit that clears ENABLE");
        env.program_stream(other, c);
      end else begin
        env.program_stream(other, c);
        base.commit_sched();
        watch.mark(env.bus.last_write_resp_cycle, "commit that clears ENABLE");
      end
      restart_start_key = keyed ?
          grid_after(main_key + offset, other_spacing, env.safe_start_key(3000)) : 0;
      env.regs.set_start_key(restart_start_key);
      env.wait_cycles($urandom_range(40));

      // the commands, back to back
      env.tx_sb.stop_stream(other);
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

      // the restart of the last start, after the frames released by the first response
      restart_key = first_key(restart_start_key, responses[$]);
      keep_released(other, responses[0]);
      base.plan_frames(other, restart_key, other_frames, plan);
      base.expect_more(plan);
      plan = {};
      watch.new_key = restart_key;
      watch.new_keyed = 1;
      $display(
          "[hold] %s: stream %0d keyed from %0d, stream %0d restarted at %0d%s, %0d starts of every stream answered in cycles %0d to %0d",
          what, MAIN, main_key, other, restart_key, keyed ? " (START_KEY)" : "", writes,
          responses[0], responses[$]);
      if (with_commit) $display("[hold] %s: commit answered in cycle %0d", what, commit_response);

      check_running('{MAIN, other}, what);

      // every frame keyed well before now has left, then both streams stopped
      wait_until(responses[$] + AFTER_CYCLES);
      wait_until(restart_key / WORD_BYTES + 1500);
      check_sent('{MAIN, other}, what);
      stop_streams('{MAIN, other});
      tb_report::check(watch.new_next != 0, $sformatf(
                       "[hold] %s: stream %0d sent no frame after its restart", what, other));
      $display("[hold] %s: %0d frames of stream %0d late, latest by %0d columns", what,
               watch.round_late, MAIN, watch.round_worst);
      env.regs.wait_commit_idle();
      base.disable_stream(other);
      check_idle($sformatf("after %s", what));
      env.check_port_counters();
    end

    base.print_sched_summary();
    $display("[hold] stream %0d: %0d frames checked, %0d late, latest by %0d columns", MAIN,
             watch.checked, watch.late, watch.worst_columns);
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
  endtask
endclass
