// Timed start and stop tests near the visits of the table sweep.

// FRAME 0 WATCH
// Frame 0 of a timed start starts at the column of START, or where the port rule lets it
// after the frame before it.
class tb_visit_watch extends tb_frame_sink;
  tb_model model;
  tb_stream_cfg sig_cfg;  // signature placement shared by the watched streams
  bit [127:0] start[int];
  bit [31:0] first_seq[int];
  string label[int];
  longint unsigned started_column[int];  // frames 0 seen since the last batch was watched
  longint unsigned started_at[int];
  bit seen_any;
  longint unsigned latest;  // latest start that the port rule gives the next frame
  int unsigned checked;
  int unsigned late;
  longint unsigned worst_columns;

  function new(tb_model model);
    this.model = model;
  endfunction

  function void watch(int stream, bit [127:0] start_time, bit [31:0] seq, string what);
    if (start.size() == 0) begin
      started_column.delete();
      started_at.delete();
    end
    sig_cfg = model.cfg[stream];
    start[stream] = start_time;
    first_seq[stream] = seq;
    label[stream] = what;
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
      if (start.exists(stream) && seq == first_seq[stream]) check_first(f, stream);
    end
    seen_any = 1;
    latest = round_up8(f.start + 8 + longint'(f.data.size()) + longint'(ipg)) & STIME_MASK;
  endfunction

  function void check_first(tb_frame f, int stream);
    longint unsigned from = (f.cycle > 4000) ? f.cycle - 4000 : 0;
    longint unsigned column = model.tod_column(start[stream], from);
    longint unsigned allowed = column;
    longint unsigned columns;
    if (seen_any && stime_before(column, latest)) allowed = latest;
    checked++;
    check_order(f, stream, column);
    if (stime_before(f.start, column)) begin
      tb_report::error($sformatf(
                       "[visit] stream %0d frame 0 (%s) starts at %0d, before the column of START %0d",
                       stream, label[stream], f.start, column));
    end else if (stime_before(allowed, f.start)) begin
      columns = ((f.start - allowed) & STIME_MASK) / COLUMN_BYTES;
      late++;
      if (columns > worst_columns) worst_columns = columns;
      tb_report::error($sformatf(
                       "[visit] stream %0d frame 0 (%s) starts at %0d, %0d columns after the first legal column at or after START (%0d)",
                       stream, label[stream], f.start, columns, allowed));
    end
    start.delete(stream);
  endfunction

  // Frames 0 start in the order of their START columns
  function void check_order(tb_frame f, int stream, longint unsigned column);
    foreach (started_column[other])
    if (stime_before(column, started_column[other]))
      tb_report::error($sformatf(
                       "[visit] stream %0d frame 0 (%s) with START column %0d starts at %0d, after stream %0d frame 0 with the later START column %0d at %0d",
                       stream, label[stream], column, f.start, other, started_column[other],
                       started_at[other]));
    started_column[stream] = column;
    started_at[stream] = f.start;
  endfunction
endclass

class tb_tests_visit;
  tb_tests base;
  tb_env env;
  virtual tb_if vif;
  tb_visit_watch watch;
  int write_latency;  // cycles from the wait to the response of a register write
  longint unsigned first_visit[int];  // cycles from the event to a row's first visit found
  int period;  // cycles between two visits of row 255

  localparam longint unsigned NEAR_NS = 4096;  // a visit places START at most this far ahead
  localparam longint unsigned VISIT_LEAD_BYTES = 24640;
  localparam int REVISIT_CYCLES = 768;
  localparam int LATE_EFFECT_CYCLES = 16;  // latest effect of a STEP after its response

  function new(tb_tests base);
    this.base = base;
    env = base.env;
    vif = base.vif;
  endfunction

  task run(string name, output bit known);
    known = 1;
    case (name)
      "sched_timed_commit_visit": test_timed_commit_visit();
      "sched_timed_step_visit": test_timed_step_visit();
      "sched_timed_stop_step": test_timed_stop_step();
      "sched_timed_stop_commit": test_timed_stop_commit();
      default: known = 0;
    endcase
  endtask

  // HELPERS
  task wait_until(longint unsigned cycle);
    while (vif.cyc < cycle) @(posedge vif.clk);
  endtask

  // Register write whose response falls in the given cycle, with random bus timing off
  task write_at(longint unsigned cycle, bit [19:0] addr, bit [31:0] data,
                output longint unsigned response);
    if (cycle > longint'(write_latency)) wait_until(cycle - longint'(write_latency));
    env.regs.write(addr, data);
    response = env.bus.last_write_resp_cycle;
  endtask

  task measure_write_latency();
    longint unsigned issued;
    env.bus.random_timing = 0;
    @(posedge vif.clk);
    issued = vif.cyc;
    env.regs.write(REG_TOD_STEP_NS, 0);
    write_latency = int'(env.bus.last_write_resp_cycle - issued);
  endtask

  function bit [19:0] ext_addr(int stream, int word);
    return STREAM_EXT_BASE + 20'(stream * STREAM_STRIDE + 4 * word);
  endfunction

  function bit [19:0] table_addr(int stream, int word);
    return STREAM_TABLE_BASE + 20'(stream * STREAM_STRIDE + 4 * word);
  endfunction

  task write_start(int stream, bit [127:0] start);
    env.model.cfg[stream].set_start_time(start);
    for (int w = X_START_SEC; w <= X_START_FRAC; w++)
      env.regs.write(ext_addr(stream, w), env.model.cfg[stream].sched_ext[w]);
  endtask

  task write_stop(int stream, bit [127:0] stop);
    env.model.cfg[stream].set_stop_time(stop);
    env.regs.write(ext_addr(stream, X_STOP_SEC), env.model.cfg[stream].sched_ext[X_STOP_SEC]);
    env.regs.write(ext_addr(stream, X_STOP_NS), env.model.cfg[stream].sched_ext[X_STOP_NS]);
  endtask

  task write_time_ctrl(int stream, bit [31:0] value);
    env.model.cfg[stream].word[W_TIME_CTRL] = value;
    env.regs.write(table_addr(stream, W_TIME_CTRL), value);
  endtask

  task set_step(longint signed sec, longint unsigned ns);
    env.regs.write(REG_TOD_STEP_SEC, 32'(sec));
    env.regs.write(REG_TOD_STEP_NS, 32'(ns));
  endtask

  // STEP with the values already written, placed by a ToD read once it has acted
  task step_at(longint unsigned cycle, longint signed sec, longint unsigned ns,
               output longint unsigned response);
    write_at(cycle, REG_TOD_CMD, TOD_CMD_STEP, response);
    if (sec == 0 && ns == 0) return;
    env.tod.pend(tb_tod_model::CMD_STEP, env.bus.last_write_addr_cycle,
                 response + LATE_EFFECT_CYCLES, sec, longint'(ns));
    env.wait_cycles(LATE_EFFECT_CYCLES + 4);
    base.check_tod_reads();
  endtask

  task set_tod_seconds(int seconds);
    env.regs.write(REG_TOD_SET_SEC, seconds);
    env.regs.write(REG_TOD_SET_NS, 0);
    base.tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, seconds, 0);
    base.settle_tod(200);
  endtask

  function tb_stream_cfg timed_cfg(int stream, int gap, int repeat_count, bit [31:0] time_ctrl);
    tb_stream_cfg c = base.fixed_gap_cfg(64, gap, repeat_count, 32'(stream << 16), 0);
    c.word[W_TIME_CTRL] = time_ctrl;
    c.set_start_time(ns_units(1));
    c.set_stop_time(ns_units(1));
    return c;
  endfunction

  // Next frame of a stream still expected, or -1
  function int next_expected(int stream);
    int index = -1;
    foreach (env.tx_sb.expected[i])
    if (env.tx_sb.expected[i].stream == stream &&
        (index < 0 || int'(env.tx_sb.expected[i].index) < index))
      index = int'(env.tx_sb.expected[i].index);
    return index;
  endfunction

  // Replans a started stream from its key with the configuration and time base in force
  function void replan(int stream, longint unsigned key, int count);
    tb_tx_desc again[$];
    tb_tx_desc fresh[$];
    int next = next_expected(stream);
    base.plan_frames(stream, key, count, again);
    foreach (again[i]) if (next >= 0 && int'(again[i].index) >= next) fresh.push_back(again[i]);
    base.replace_stream(stream, fresh);
  endfunction

  task stop_stream(int stream);
    env.regs.stream_cmd(stream, STREAM_OP_STOP);
    env.tx_sb.stop_stream(stream);
    env.wait_cycles(2000);
    env.tx_sb.trim_stream(stream);
  endtask

  task check_idle();
    for (int w = 0; w < NUM_TX_STREAMS / 32; w++)
      env.regs.check_read(REG_STREAM_RUNNING + 20'(4 * w), 0, '1, $sformatf(
                          "STREAM_RUNNING word %0d at the end", w));
  endtask

  task finish(string what);
    base.print_sched_summary();
    if (watch.checked != 0)
      $display("[visit] %s: %0d frames 0 checked, %0d late, latest by %0d columns", what,
               watch.checked, watch.late, watch.worst_columns);
    tb_report::check(env.tx_sb.unexpected == 0, "frames beyond the expected ones");
    check_idle();
  endtask

  // VISIT TIMES
  // The host cannot see when the sweep reads a row. A timed start whose START has passed is
  // keyed at its first visit plus 24,640 bytes once that is later than its command plus
  // START_LEAD_BYTES, so its frame 0 gives the visit. Each row is started delays[i] cycles after
  // a commit (or a STEP of 0 ns), and first_visit keeps the visit found, counted from that event.
  // A row whose frame 0 took the command's key gives no visit and is taken as visited 256
  // cycles after its start.
  task find_visits(int rows[$], int delays[$], bit after_step);
    tb_sched_rec rec;
    tb_frame_sink scored[$] = env.tx_mon.sinks;
    longint unsigned event_cycle;
    longint unsigned issued[int];
    int order[$];
    foreach (rows[i]) env.program_stream(rows[i], timed_cfg(rows[i], 100, 1, 1));
    base.commit_sched();
    rec = new(env.model, env.model.cfg[rows[0]]);
    env.tx_mon.sinks = {rec};
    env.regs.set_start_key(0);
    if (after_step) begin
      set_step(0, 0);
      write_at(vif.cyc + 20, REG_TOD_CMD, TOD_CMD_STEP, event_cycle);
    end else begin
      write_at(vif.cyc + 20, REG_CMD, CMD_STREAM_COMMIT, event_cycle);
    end
    foreach (rows[i]) order.push_back(i);
    order.sort() with (delays[item]);
    foreach (order[i]) begin
      int row = rows[order[i]];
      wait_until(event_cycle + longint'(delays[order[i]]));
      env.regs.stream_cmd(row, STREAM_OP_START);
      issued[row] = env.bus.last_write_resp_cycle;
    end
    for (int waited = 0; rec.sent.size() < rows.size() && waited < 5000; waited += 10)
      env.wait_cycles(10);
    env.tx_mon.sinks = scored;
    foreach (rows[i]) begin
      int row = rows[i];
      bit found = 0;
      foreach (rec.sent[k]) begin
        longint unsigned start = rec.sent[k].start;
        longint unsigned visit = (start - VISIT_LEAD_BYTES) / WORD_BYTES;
        if (rec.sent[k].stream != row) continue;
        found = 1;
        if (start % WORD_BYTES != 0 || start == issued[row] * WORD_BYTES + START_LEAD_BYTES) begin
          $display("[visit] row %0d: frame 0 at %0d gives no visit", row, start);
          first_visit.delete(row);
          break;
        end
        first_visit[row] = visit - event_cycle;
        $display("[visit] row %0d: started %0d cycles after the %s, visited %0d cycles after it",
                 row, issued[row] - event_cycle, after_step ? "STEP" : "commit", first_visit[row]);
        tb_report::check(visit <= issued[row] + REVISIT_CYCLES + LATE_EFFECT_CYCLES, $sformatf(
                         "[visit] row %0d: first visit %0d cycles after its start command",
                         row, visit - issued[row]));
      end
      tb_report::check(found, $sformatf("[visit] row %0d: frame 0 of the passed START never left",
                                        row));
      // Any visit time serves the checks, which hold wherever the visits fall.
      if (!first_visit.exists(row)) first_visit[row] = longint'(delays[i] + 256);
    end
  endtask

  // Visits of every row a commit after, and the period of row 255 from a second commit
  task find_commit_visits(int rows[$]);
    int delays[$];
    longint unsigned first;
    foreach (rows[i]) delays.push_back(400);
    find_visits(rows, delays, 0);
    first = first_visit[255];
    find_visits('{255}, '{int'(first) + 40}, 0);
    period = int'(first_visit[255] - first);
    if (period < 256 || period > REVISIT_CYCLES) period = 512;
    first_visit[255] = first;
    $display("[visit] row 255 is visited every %0d cycles", period);
  endtask

  // 1. COMMIT NEAR A VISIT
  // Eight high rows and two low ones take START 10 ns beyond 4,096 ns at a visit. The next
  // visit places frame 0 with START 2,795 ns ahead, and only a visit more than 830 cycles after
  // the one before it keys frame 0 later than the column of START. A commit is written from 520
  // cycles before the placing visit of row 255 to 80 cycles after it, in steps of 15, and each
  // row sees it at its own offset. It changes nothing, or in odd rounds FIRST_SEQ of stream
  // 100, which never runs. Frame 0 must start at the first legal column at or after START.
  task test_timed_commit_visit();
    int rows[$] = '{241, 243, 245, 247, 249, 251, 253, 255, 1, 3};
    int rounds;
    int ahead = 10;  // visits between the commit of START and the placing one
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 41;
    env.loop_on = 0;
    base.setup_traffic();
    measure_write_latency();
    find_commit_visits(rows);
    foreach (rows[i]) env.program_stream(rows[i], timed_cfg(rows[i], 2000, 2, 1));
    env.program_stream(100, timed_cfg(100, 2000, 2, 1));
    base.commit_sched();
    watch = new(env.model);
    env.tx_mon.sinks.push_front(watch);

    for (int round = 0; round < rounds; round++) begin
      longint unsigned setup_cycle = vif.cyc + 200;
      longint unsigned placing;
      longint unsigned response;
      longint signed lead = 520 - 15 * round;
      tb_tx_desc plan[$];
      foreach (rows[i]) begin
        int row = rows[i];
        write_start(row, env.tod.at(setup_cycle + first_visit[row] + longint'(ahead * period)) +
                    ns_units(NEAR_NS + 10));
      end
      write_at(setup_cycle, REG_CMD, CMD_STREAM_COMMIT, response);
      if (response != setup_cycle)
        $display("[visit] round %0d: commit in cycle %0d, aimed at %0d", round, response,
                 setup_cycle);
      env.regs.wait_commit_idle();
      env.regs.set_start_key(0);
      foreach (rows[i]) begin
        int row = rows[i];
        base.plan_frames(row, 0, 2, plan);
        watch.watch(row, env.model.cfg[row].start_time(), env.model.cfg[row].word[W_FIRST_SEQ],
                    $sformatf("round %0d, commit %0d cycles before the placing visit", round,
                              lead + longint'(first_visit[row]) - longint'(first_visit[255])));
        env.regs.stream_cmd(row, STREAM_OP_START);
      end
      base.expect_more(plan);
      placing = response + first_visit[255] + longint'((ahead + 1) * period);
      if (round % 2 == 1) env.regs.write(table_addr(100, W_FIRST_SEQ), 32'(round));
      write_at(longint'(placing) - lead, REG_CMD, CMD_STREAM_COMMIT, response);
      env.regs.wait_commit_idle();
      base.drain_tx(20000, 200);
    end
    finish("commits near a visit");
  endtask

  // 2. STEPS NEAR A VISIT
  // STEPs of +1 ns every 50 to 200 cycles run up to the visit that places frame 0, whose START
  // lies 80 ns inside 4,096 ns there. The last STEP is written from 30 cycles before to 6 after
  // that visit, so START always lies more than 3,945 ns after it. The next visit, no more than
  // 768 cycles later, then finds START more than 24,640 bytes ahead, and frame 0 must start at
  // the first legal column at or after START on the time base after every STEP. Row 255 is
  // placed by the pass that follows a STEP, row 1 by the sweep after that pass.
  task test_timed_step_visit();
    int rows[2] = '{255, 1};
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 38;
    env.loop_on = 0;
    base.setup_traffic();
    measure_write_latency();
    find_visits('{255, 1}, '{40, 100}, 1);
    foreach (rows[i]) env.program_stream(rows[i], timed_cfg(rows[i], 2000, 2, 1));
    base.commit_sched();
    watch = new(env.model);
    env.tx_mon.sinks.push_front(watch);
    set_step(0, 1);

    for (int round = 0; round < rounds; round++) begin
      int row = rows[round%2];
      longint signed offset = -30 + 2 * (round / 2);
      longint unsigned setup_cycle = vif.cyc + 200;
      longint unsigned steps[$];
      longint unsigned placing;
      longint unsigned response;
      bit [127:0] start;
      tb_tx_desc plan[$];
      steps.push_back(setup_cycle + 600);
      while (steps[$] < setup_cycle + 2200) steps.push_back(steps[$] + $urandom_range(50, 200));
      placing = steps[$] + first_visit[row];
      start = env.tod.at(placing) + ns_units(steps.size() + NEAR_NS - 80);
      steps.push_back(longint'(placing) + offset);
      write_start(row, start);
      write_at(setup_cycle, REG_CMD, CMD_STREAM_COMMIT, response);
      env.regs.wait_commit_idle();
      base.start_timed(row);
      foreach (steps[i]) begin
        step_at(steps[i], 0, 1, response);
        tb_report::check(start > env.tod.at(response + LATE_EFFECT_CYCLES) + ns_units(3945),
                         $sformatf("[visit] test setup: STEP %0d of round %0d too close to START",
                                   i, round));
      end
      base.plan_frames(row, 0, 2, plan);
      base.expect_more(plan);
      watch.watch(row, start, env.model.cfg[row].word[W_FIRST_SEQ], $sformatf(
                  "round %0d, %0d STEPs, the last %0d cycles after the placing visit", round,
                  steps.size(), offset));
      base.drain_tx(20000, 200);
    end
    finish("STEPs near a visit");
  endtask

  // TIMED STOP HELPERS
  // A running fixed-gap stream whose STOP lies 80 ns inside 4,096 ns at the visit that takes
  // its stop key. Returns that visit and the key the stream was started with.
  task start_stopping(int row, longint unsigned setup_cycle, output longint unsigned taking,
                      output longint unsigned key, output bit [127:0] stop);
    tb_tx_desc plan[$];
    longint unsigned response;
    taking = setup_cycle + first_visit[row] + longint'(2 * period);
    stop = env.tod.at(taking) + ns_units(NEAR_NS - 80);
    stop = (stop >> 32) << 32;
    write_time_ctrl(row, 2);
    write_stop(row, stop);
    write_at(setup_cycle, REG_CMD, CMD_STREAM_COMMIT, response);
    if (response != setup_cycle)
      $display("[visit] commit in cycle %0d, aimed at %0d", response, setup_cycle);
    env.regs.wait_commit_idle();
    key = env.safe_start_key();
    base.plan_frames(row, key, 4000, plan);
    base.expect_more(plan);
    env.start_stream(row, key);
  endtask

  // The old stop key may act only at the first visit after the event, no later than
  // 768 cycles after it: the frame keyed last before the old stop column must be released
  // after that, so that the next one reaches the head of the launch order later still.
  function void check_old_key_late(int row, longint unsigned last_effect, string what);
    longint unsigned last_key = 0;
    foreach (env.tx_sb.expected[i])
    if (env.tx_sb.expected[i].stream == row && env.tx_sb.expected[i].key > last_key)
      last_key = env.tx_sb.expected[i].key;
    tb_report::check(last_key > (last_effect + REVISIT_CYCLES) * WORD_BYTES + LOOKAHEAD_BYTES,
                     $sformatf("[visit] test setup: %s, the old stop key of row %0d may act",
                               what, row));
  endfunction

  task check_running(int row, string what);
    bit [31:0] running;
    env.regs.read(REG_STREAM_RUNNING + 20'(4 * (row / 32)), running);
    tb_report::check(running[row%32], $sformatf(
                     "[visit] stream %0d idle after %s, although its stop key was dropped or moved",
                     row, what));
  endtask

  // 3. STEP NEAR THE VISIT THAT TAKES A STOP KEY
  // A STEP of -1 ms is written from 36 cycles before to 4 after the visit that takes the stop
  // key, so the stream must run on to STOP on the new time base. With +JUMPS=n, n STEPs are
  // written 200 cycles apart, and the old key must still be gone 768 cycles after the first.
  task test_timed_stop_step();
    int rows[2] = '{255, 1};
    int rounds;
    int jumps;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 42;
    if (!$value$plusargs("JUMPS=%d", jumps)) jumps = 1;
    env.loop_on = 0;
    base.setup_traffic();
    set_tod_seconds(10);
    measure_write_latency();
    find_commit_visits('{255, 1});
    foreach (rows[i]) env.program_stream(rows[i], timed_cfg(rows[i], 100, 0, 2));
    base.commit_sched();
    watch = new(env.model);
    set_step(-1, 999_000_000);

    for (int round = 0; round < rounds; round++) begin
      int row = rows[round%2];
      longint signed offset = -36 + 2 * (round / 2);
      longint unsigned taking;
      longint unsigned key;
      longint unsigned first_response;
      longint unsigned response;
      bit [127:0] stop;
      string what;
      start_stopping(row, vif.cyc + 200, taking, key, stop);
      what = $sformatf("round %0d, %0d STEPs of -1 ms from %0d cycles after the visit", round,
                       jumps, offset);
      for (int j = 0; j < jumps; j++) begin
        step_at(longint'(taking) + offset + 200 * j, -1, 999_000_000, response);
        if (j > 0) continue;
        first_response = response;
        check_old_key_late(row, response + LATE_EFFECT_CYCLES, what);
      end
      replan(row, key, 4000);
      wait_until(first_response + REVISIT_CYCLES + 1500);
      check_running(row, what);
      stop_stream(row);
    end
    finish("STEPs near the stop visit");
  endtask

  // 4. COMMIT NEAR THE VISIT THAT TAKES A STOP KEY
  // A commit written from 20 cycles before to 8 after the visit that takes the stop key moves
  // STOP 20 us on, or clears STOP_AT. The old key may apply only until the next visit.
  task test_timed_stop_commit();
    int rows[2] = '{255, 1};
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 29;
    env.loop_on = 0;
    base.setup_traffic();
    measure_write_latency();
    find_commit_visits('{255, 1});
    foreach (rows[i]) env.program_stream(rows[i], timed_cfg(rows[i], 100, 0, 2));
    base.commit_sched();
    watch = new(env.model);

    for (int round = 0; round < rounds; round++) begin
      int row = rows[round%2];
      bit clear = (round / 2) % 2;
      longint signed offset = -20 + round;
      longint unsigned taking;
      longint unsigned key;
      longint unsigned response;
      bit [127:0] stop;
      string what;
      start_stopping(row, vif.cyc + 200, taking, key, stop);
      what = $sformatf("round %0d, commit %s %0d cycles after the visit", round,
                       clear ? "clearing STOP_AT" : "moving STOP 20 us on", offset);
      if (clear) write_time_ctrl(row, 0);
      else write_stop(row, stop + ns_units(20_000));
      write_at(longint'(taking) + offset, REG_CMD, CMD_STREAM_COMMIT, response);
      check_old_key_late(row, response, what);
      replan(row, key, 4000);
      env.regs.wait_commit_idle();
      wait_until(response + REVISIT_CYCLES + 1500);
      check_running(row, what);
      stop_stream(row);
    end
    finish("commits near the stop visit");
  endtask
endclass
