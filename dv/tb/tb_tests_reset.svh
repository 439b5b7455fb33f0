// Reset tests: the whole-block reset in traffic and at the ports, and the path resets in CTRL.

// Frames cut by an error word, as the transmit monitor gives them
class tb_abort_log extends tb_frame_sink;
  tb_frame frames[$];

  virtual function void put(tb_frame f);
    if (f.aborted) frames.push_back(f);
  endfunction
endclass

class tb_tests_reset;
  tb_tests base;
  tb_tests_an an_tests;
  tb_env env;
  virtual tb_if vif;
  tb_abort_log aborts;

  // transmit words recorded cycle by cycle
  bit [255:0] word_data[$];
  bit [31:0] word_ctrl[$];
  bit word_low[$];  // i_rst_n sampled low at the edge that began the word's cycle

  // planned frames of stream 0, where the port rule places them, and their bytes
  tb_tx_desc plan[$];
  longint unsigned plan_start[$];
  tb_bytes_t plan_bytes[$];

  function new(tb_tests base);
    this.base = base;
    an_tests = new(base);
    env = base.env;
    vif = base.vif;
    aborts = new();
  endfunction

  task run(string name, output bit known);
    known = 1;
    case (name)
      "reset_whole_frame": test_whole_frame();
      "reset_whole_access": test_whole_access();
      "reset_whole_rx": test_whole_rx();
      "reset_ctrl_timing": test_ctrl_timing();
      default: known = 0;
    endcase
  endtask

  // RECORDING
  // Transmit words of the next `count` cycles
  task record_words(int count);
    word_data = {};
    word_ctrl = {};
    word_low  = {};
    repeat (count) begin
      bit low;
      @(posedge vif.clk);
      low = !vif.rst_n;
      @(negedge vif.clk);
      word_data.push_back(vif.tx_data);
      word_ctrl.push_back(vif.tx_ctrl);
      word_low.push_back(low);
    end
  endtask

  // Waits for the edge that begins `cycle`
  task wait_cycle_start(longint unsigned cycle);
    if (vif.cyc + 1 >= cycle) begin
      tb_report::error($sformatf("setup: cycle %0d already reached, now %0d", cycle, vif.cyc));
      return;
    end
    do @(posedge vif.clk); while (vif.cyc + 1 < cycle);
  endtask

  function void detach_scoreboard();
    foreach (env.tx_mon.sinks[i]) begin
      if (env.tx_mon.sinks[i] == env.tx_sb) begin
        env.tx_mon.sinks.delete(i);
        return;
      end
    end
  endfunction

  function void attach_scoreboard();
    foreach (env.tx_mon.sinks[i]) if (env.tx_mon.sinks[i] == env.tx_sb) return;
    env.tx_mon.sinks.push_front(env.tx_sb);
  endfunction

  // WIRE OF THE PLAN
  // Places the planned frames by the port rule, as the scoreboard does, and builds their bytes
  function void place_plan();
    bit first = 1;
    longint unsigned end_time = 0;
    int dic = 0;
    plan_start = {};
    plan_bytes = {};
    foreach (plan[j]) begin
      int dic_next;
      bit sig_fit;
      longint unsigned cand = env.tx_sb.candidate(first, end_time, dic, dic_next);
      longint unsigned start = round_up8(plan[j].key);
      if (!first && !stime_before(cand, start)) start = cand;
      if (!first && start != cand) dic_next = 0;
      dic = dic_next;
      first = 0;
      end_time = start + 8 + longint'(plan[j].len);
      plan_start.push_back(start);
      plan_bytes.push_back(env.model.build_frame(plan[j], start, sig_fit));
    end
  endfunction

  // Programs stream 0 and starts it at a key of its own, with `count` frames planned
  task start_plan(tb_stream_cfg c, int count, int margin_cycles = 160);
    longint unsigned key;
    env.program_stream(0, c);
    env.regs.commit_streams();
    key  = env.safe_start_key(margin_cycles);
    plan = {};
    env.model.plan_stream(0, key, count, plan);
    place_plan();
    foreach (plan[j]) env.tx_sb.expected.push_back(plan[j]);
    env.start_stream(0, key);
  endtask

  function void wire_byte(longint unsigned t, output byte unsigned value, output bit is_ctrl);
    value   = CH_IDLE;
    is_ctrl = 1;
    foreach (plan_start[j]) begin
      longint unsigned s = plan_start[j];
      longint unsigned length = plan_bytes[j].size();
      if (t < s || t > s + 8 + length) continue;
      is_ctrl = (t == s) || (t == s + 8 + length);
      if (t == s) value = CH_START;
      else if (t < s + 7) value = PREAMBLE_BYTE;
      else if (t == s + 7) value = SFD_BYTE;
      else if (t < s + 8 + length) value = plan_bytes[j][t-s-8];
      else value = CH_TERM;
    end
  endfunction

  function void model_word(longint unsigned cycle, output bit [255:0] data, output bit [31:0] ctrl);
    for (int i = 0; i < WORD_BYTES; i++) begin
      byte unsigned value;
      bit is_ctrl;
      wire_byte(WORD_BYTES * cycle + longint'(i), value, is_ctrl);
      data[8*i+:8] = value;
      ctrl[i] = is_ctrl;
    end
  endfunction

  // Planned frame whose terminate is still to come after the word of `cycle`, or -1
  function int frame_open_after(longint unsigned cycle);
    longint unsigned next = WORD_BYTES * (cycle + 1);
    foreach (plan_start[j])
    if (plan_start[j] < next && plan_start[j] + 8 + plan_bytes[j].size() >= next) return j;
    return -1;
  endfunction

  // Planned frames whose terminate lies in the word of `cycle` or before it
  function int frames_ended_by(longint unsigned cycle);
    int count = 0;
    foreach (plan_start[j])
    if (plan_start[j] + 8 + plan_bytes[j].size() < WORD_BYTES * (cycle + 1)) count++;
    return count;
  endfunction

  function bit is_idle(int index);
    return word_ctrl[index] == '1 && word_data[index] == {32{CH_IDLE}};
  endfunction

  function bit is_error(int index);
    return word_ctrl[index] == '1 && word_data[index] == {32{CH_ERROR}};
  endfunction

  function string word_text(int index);
    return $sformatf("ctrl 0x%08x data 0x%064x", word_ctrl[index], word_data[index]);
  endfunction

  // The frame cut after the word of `cycle`: the monitor's copy must hold the planned bytes
  // up to the end of that word
  function void check_cut_frame(int open, longint unsigned cycle, string label);
    tb_frame f;
    longint unsigned bytes = WORD_BYTES * (cycle + 1) - plan_start[open] - 8;
    if (aborts.frames.size() != 1) begin
      tb_report::error($sformatf("%s: %0d frames cut, expected 1", label, aborts.frames.size()));
      return;
    end
    f = aborts.frames[0];
    tb_report::check(f.data.size() == bytes, $sformatf(
                     "%s: cut frame holds %0d bytes, expected %0d", label, f.data.size(), bytes));
    foreach (f.data[i]) begin
      if (i >= bytes) break;
      if (f.data[i] != plan_bytes[open][i]) begin
        tb_report::error($sformatf(
                         "%s: cut frame byte %0d is 0x%02x, expected 0x%02x",
                         label,
                         i,
                         f.data[i],
                         plan_bytes[open][i]
                         ));
        break;
      end
    end
  endfunction

  // RECEIVE FRAMES
  // Bytes of a frame with a good signature of `stream`, stamped 0
  function tb_bytes_t rx_bytes(int length, int stream, bit [31:0] seq);
    tb_bytes_t data = new[length];
    foreach (data[i]) data[i] = 8'(i * 7 + stream);
    if (length >= 64)
      tb_model::put_signature(data, length - 4 - SIGNATURE_BYTES, 0, 0, 16'(stream), seq);
    tb_model::put_fcs(data, 0);
    return data;
  endfunction

  // A frame that the channel sends from column `column` on
  function void inject(int length, int stream, bit [31:0] seq, longint unsigned column);
    tb_frame f = new();
    f.data  = rx_bytes(length, stream, seq);
    f.start = column;
    env.channel.pending.push_back(f);
  endfunction

  // Drives a frame from column `column` of the current cycle's word on, so that words sampled
  // while i_rst_n is low carry it too. Each word is driven just after the environment has
  // driven its own, and the channel must have nothing to send meanwhile.
  task drive_rx_frame(int length, int column);
    tb_bytes_t data = rx_bytes(length, 5, 0);
    byte unsigned line[$];
    bit line_ctrl[$];
    repeat (COLUMN_BYTES * column) begin
      line.push_back(CH_IDLE);
      line_ctrl.push_back(1);
    end
    line.push_back(CH_START);
    line_ctrl.push_back(1);
    repeat (6) begin
      line.push_back(PREAMBLE_BYTE);
      line_ctrl.push_back(0);
    end
    line.push_back(SFD_BYTE);
    line_ctrl.push_back(0);
    foreach (data[i]) begin
      line.push_back(data[i]);
      line_ctrl.push_back(0);
    end
    line.push_back(CH_TERM);
    line_ctrl.push_back(1);
    while (line.size() != 0) begin
      bit [255:0] word;
      bit [ 31:0] ctrl;
      @(negedge vif.clk);
      #0.1;
      for (int i = 0; i < WORD_BYTES; i++) begin
        word[8*i+:8] = (line.size() != 0) ? line.pop_front() : CH_IDLE;
        ctrl[i] = (line_ctrl.size() != 0) ? line_ctrl.pop_front() : 1'b1;
      end
      vif.rx_data = word;
      vif.rx_ctrl = ctrl;
    end
  endtask

  // One write and one read raised in the same cycle, with the cycles of their handshakes
  task access_pair(bit [19:0] write_addr, bit [31:0] write_data, bit [19:0] read_addr,
                   output bit [1:0] write_resp, output bit [1:0] read_resp,
                   output bit [31:0] read_data, output longint unsigned write_cycle,
                   output longint unsigned read_cycle);
    fork
      env.bus.write(write_addr, write_data, 4'hF, write_resp, 1);
      env.bus.read(read_addr, read_data, read_resp, 1);
    join
    write_cycle = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
        env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
    read_cycle = env.bus.last_read_addr_cycle;
  endtask

  // Words of the first cycle of a transmit reset and after it, recorded from index `first`:
  // the error word when frame `open` was being sent and idle when none was, then idle
  function void check_reset_words(int first, int open, string label);
    if (open >= 0)
      tb_report::check(is_error(first), $sformatf(
                       "%s: frame open, first word of the reset is %s, expected the error word",
                       label,
                       word_text(
                           first
                       )
                       ));
    else
      tb_report::check(
          is_idle(first), $sformatf(
          "%s: no frame open, first word of the reset is %s, expected idle", label, word_text(first)
          ));
    for (int i = first + 1; i < word_data.size(); i++) begin
      if (!is_idle(i)) begin
        tb_report::error(
            $sformatf(
            "%s: word %0d after the first word of the reset is %s", label, i - first, word_text(i)
            ));
        break;
      end
    end
    if (open < 0)
      tb_report::check(aborts.frames.size() == 0, $sformatf(
                       "%s: %0d frames cut with no frame open", label, aborts.frames.size()));
  endfunction

  // 1. WHOLE-BLOCK RESET IN TRAFFIC
  // Stream 0 sends 100-byte frames every 120 bytes, so the frame starts go round the four
  // columns and 15 words hold every place of a frame. The first low edge begins one of those
  // words in each trial, with resets of 2 edges and then of 3 to 5, and one reset of 8 edges
  // lands inside a 1,518-byte frame.
  task whole_frame_trial(int trial, int length, int offset, int edges);
    string label = $sformatf("[reset] trial %0d (offset %0d, %0d edges)", trial, offset, edges);
    longint unsigned cycle;
    int open;
    int ended;
    int unsigned matched_before;

    env.write_templates(16);
    start_plan(base.fixed_gap_cfg(length, 12, 0, 32'(1000 * trial), 0), 40);

    // the first low edge begins `cycle`, so a frame open after the word before it is cut
    cycle = plan_start[4] / WORD_BYTES + longint'(offset);
    open = frame_open_after(cycle - 1);
    ended = frames_ended_by(cycle - 1);
    matched_before = env.tx_sb.matched;
    aborts.frames = {};
    wait_cycle_start(cycle - 1);
    fork
      record_words(edges + 40);
      env.whole_reset(edges);
    join

    tb_report::check(word_low[0] && word_low[edges-1] && !word_low[edges], $sformatf(
                     "%s: i_rst_n not sampled low at exactly the planned edges", label));
    check_reset_words(0, open, label);
    if (open >= 0) check_cut_frame(open, cycle - 1, label);
    tb_report::check(env.tx_sb.matched - matched_before == ended, $sformatf(
                     "%s: %0d frames ended before the reset, model %0d",
                     label,
                     env.tx_sb.matched - matched_before,
                     ended
                     ));
    $display("%s: reset from schedule time %0d, %s", label, WORD_BYTES * cycle,
             (open >= 0) ? $sformatf("frame %0d cut after %0d bytes", open,
                                     WORD_BYTES * cycle - plan_start[open] - 8) : "no frame open");
  endtask

  task test_whole_frame();
    int trial = 0;
    env.loop_on = 0;
    env.tx_mon.sinks.push_back(aborts);
    base.setup_traffic();
    for (int offset = 0; offset < 15; offset++) whole_frame_trial(trial++, 100, offset, 2);
    for (int offset = 0; offset < 15; offset++)
      whole_frame_trial(trial++, 100, offset, 3 + offset % 3);
    whole_frame_trial(trial++, 1518, 20, 8);

    // loopback through the analyzers after the last reset
    env.loop_on = 1;
    base.setup_traffic();
    env.program_stream(0, base.fixed_gap_cfg(256, 100, 100, 0, 1));
    env.regs.commit_streams();
    begin
      longint unsigned key = env.safe_start_key();
      base.expect_streams('{0}, '{key}, '{100});
      env.start_stream(0, key);
    end
    env.drain(100000);
    env.print_tx_summary();
    env.check_stream_results(0);
    env.check_port_counters();
  endtask

  // 2. ACCESSES IN THE FIRST CYCLES AFTER THE WHOLE-BLOCK RESET
  // One write and one read are raised together in cycle 0, 1, 2 or 3 after a reset, each pair on
  // a region behind a path unit. A read accepted with the write's last half is performed after
  // the write, so it returns what the write left.
  task whole_access_pair(int cycle, int edges, bit [19:0] write_addr, bit [31:0] write_data,
                         bit [19:0] read_addr, output bit [1:0] read_resp,
                         output bit [31:0] read_data, output bit read_after, input string label);
    bit [1:0] write_resp;
    longint unsigned write_cycle;
    longint unsigned read_cycle;
    env.whole_reset(edges);
    repeat (cycle) @(posedge vif.clk);
    access_pair(write_addr, write_data, read_addr, write_resp, read_resp, read_data, write_cycle,
                read_cycle);
    tb_report::check(write_resp == RESP_OKAY, $sformatf(
                     "%s: write raised in cycle %0d answered %0d", label, cycle, write_resp));
    tb_report::check(write_cycle == cycle && read_cycle == cycle, $sformatf(
                     "%s: requests raised in cycle %0d accepted in cycles %0d (write) and %0d (read)",
                     label,
                     cycle,
                     write_cycle,
                     read_cycle
                     ));
    read_after = read_cycle >= write_cycle;
  endtask

  task test_whole_access();
    int edges[4] = '{2, 5, 3, 2};
    bit [1:0] resp;
    bit [31:0] data;
    bit after;
    tb_rx_state initial_state = new();
    tb_stream_cfg idle_row = base.fixed_gap_cfg(64, 1000, 1, 0, 0);
    env.loop_on = 0;
    base.setup_traffic();
    initial_state.state_clear(0);

    // row 7 written in both banks with ENABLE clear, so that the memories hold known values
    idle_row.word[W_GEN_CTRL][8] = 0;
    for (int bank = 0; bank < 2; bank++) begin
      env.program_stream(7, idle_row);
      env.regs.commit_streams();
    end
    for (int cycle = 0; cycle < 4; cycle++) begin
      string label;
      int index = $urandom_range(0, 10);
      bit [31:0] word = $urandom;
      bit [10:0] pre = 11'($urandom);

      // template window
      label = $sformatf("[reset] template word %0d", index);
      whole_access_pair(cycle, edges[cycle], TEMPLATE_BASE + 20'(4 * index), word,
                        TEMPLATE_BASE + 20'(4 * index), resp, data, after, label);
      tb_report::check(resp == RESP_OKAY && (!after || data == word), $sformatf(
                       "%s: read with the write in cycle %0d answered %0d with 0x%08x, wrote 0x%08x",
                       label,
                       cycle,
                       resp,
                       data,
                       word
                       ));
      env.regs.check_read(TEMPLATE_BASE + 20'(4 * index), word, '1, $sformatf(
                          "%s written in cycle %0d, read again", label, cycle));

      // capture configuration
      label = "[reset] CAP_PRE";
      whole_access_pair(cycle, edges[cycle], REG_CAP_PRE, 32'(pre), REG_CAP_PRE, resp, data, after,
                        label);
      tb_report::check(resp == RESP_OKAY && (!after || data[10:0] == pre), $sformatf(
                       "%s: read with the write in cycle %0d answered %0d with 0x%08x, wrote 0x%03x",
                       label,
                       cycle,
                       resp,
                       data,
                       pre
                       ));
      env.regs.check_read(REG_CAP_SLICE, 16383, 32'h3FFF, "CAP_SLICE after the reset");
      env.regs.check_read(REG_CAP_PRE, 32'(pre), 32'h7FF, "CAP_PRE read again");

      // capture command beside STATUS
      label = "[reset] CAP_CMD ARM";
      whole_access_pair(cycle, edges[cycle], REG_CAP_CMD, CAP_CMD_ARM, REG_STATUS, resp, data,
                        after, label);
      tb_report::check(resp == RESP_OKAY && data[4:0] == 0, $sformatf(
                       "%s: STATUS read in cycle %0d answered %0d with 0x%08x, expected 0",
                       label,
                       cycle,
                       resp,
                       data
                       ));
      env.regs.check_read(REG_CAP_STATUS, 1, 32'hF, $sformatf(
                          "CAP_STATUS after an ARM in cycle %0d", cycle));

      // STREAM_CMD start beside the result window. The stream table is undefined after the
      // reset, so what the start does is not known, and a transmit path reset ends it.
      label = "[reset] STREAM_CMD start";
      detach_scoreboard();
      whole_access_pair(cycle, edges[cycle], REG_STREAM_CMD, {
                        15'd0, 1'b0, 6'd0, 2'(STREAM_OP_START), 8'd7}, env.regs.result_addr(
                        5, R_FILL), resp, data, after, label);
      tb_report::check(resp == RESP_OKAY && data[6:0] == 7'd64, $sformatf(
                       "%s: result word A read in cycle %0d answered %0d with %0d, expected 64",
                       label,
                       cycle,
                       resp,
                       data[6:0]
                       ));
      env.regs.check_read(env.regs.result_addr(5, R_WINDOW), initial_state.window[31:0], '1,
                          "result word WINDOW after the reset");
      env.regs.check_read(HIST_BASE + 20'(5 * STREAM_STRIDE + 8 * 15), 0, '1,
                          "latency bin 15 after the reset");
      env.regs.write(REG_CTRL, 1);
      env.wait_cycles(20);
      env.regs.write(REG_CTRL, 0);
      env.wait_cycles(20);
      attach_scoreboard();
    end

    // a template word written in cycle 0 reaches the frames
    env.whole_reset(2);
    begin
      int index = 6;
      bit [31:0] word = 32'hC3A5_5A3C;
      env.template_words[index] = word;
      env.regs.write(TEMPLATE_BASE + 20'(4 * index), word, RESP_OKAY, 1);
      tb_report::check(env.bus.last_write_addr_cycle == 0 && env.bus.last_write_data_cycle == 0,
                       "template write raised in cycle 0 not accepted in cycle 0");
      for (int b = 0; b < 4; b++) env.model.template_mem[4*index+b] = word[8*b+:8];
      for (int i = 0; i < 16; i++) begin
        if (i == index) continue;
        env.regs.write(TEMPLATE_BASE + 20'(4 * i), env.template_words[i]);
        for (int b = 0; b < 4; b++) env.model.template_mem[4*i+b] = env.template_words[i][8*b+:8];
      end
    end
    env.loop_on = 1;
    env.analyzer_config(0, 9216, 0);
    env.program_stream(0, base.fixed_gap_cfg(128, 200, 50, 0, 0));
    env.regs.commit_streams();
    begin
      longint unsigned key = env.safe_start_key();
      base.expect_streams('{0}, '{key}, '{50});
      env.start_stream(0, key);
    end
    env.drain(100000);
    env.print_tx_summary();
    env.check_stream_results(0);
    env.check_port_counters();
  endtask

  // 3. RECEIVE WORDS AROUND CYCLE 0
  // Frames on the receive wire around the end of whole-block resets of 2 to 8 edges. A frame
  // whose start is in a word sampled while i_rst_n is low is not decoded, although it runs on
  // into cycle 0 and later, and a frame from cycle 0 is. A frame of stream 5 later in each trial
  // shows the decoder and the analyzers running on.
  task test_whole_rx();
    int edges  [6] = '{2, 3, 2, 5, 8, 2};
    int decoded[6] = '{1, 1, 2, 2, 1, 2};
    env.loop_on = 1;
    for (int trial = 0; trial < 6; trial++) begin
      fork
        begin
          env.whole_reset(edges[trial]);
          case (trial)
            2: inject(64, 5, 0, 0);
            3: inject(64, 5, 0, 3);
            5: inject(1518, 5, 0, 0);
            default: ;
          endcase
          inject(200, 5, 1, 4 * 600);
        end
        begin
          // from the edge that begins the last cycle of the reset, or the one before it
          repeat (edges[trial] - ((trial == 4) ? 2 : 1)) @(posedge vif.clk);
          case (trial)
            0: drive_rx_frame(64, 0);
            1: drive_rx_frame(1518, 3);
            2: drive_rx_frame(16, 0);
            4: drive_rx_frame(9216, 1);
            default: ;
          endcase
        end
      join
      while (env.channel.busy()) env.wait_cycles(1);
      env.wait_cycles(100);
      tb_report::check(env.model.counter[PC_RX_FRAMES] == 64'(decoded[trial]), $sformatf(
                       "[reset] trial %0d: model counts %0d frames, expected %0d",
                       trial,
                       env.model.counter[PC_RX_FRAMES],
                       decoded[trial]
                       ));
      env.check_port_counters();
      an_tests.check_port_hist(env.model.an.snap_hist, env.model.an.snap_hist, $sformatf(
                               "trial %0d", trial));
      env.check_stream_results(5);
      $display("[reset] trial %0d: %0d edges, %0d frames decoded after the reset", trial,
               edges[trial], decoded[trial]);
    end
  endtask

  // 4. CTRL RESETS
  // The CTRL writes go without random delays or stalls, so that each response is taken in its
  // first cycle. TX_RESET is written eight times in traffic, at places of the 15-word pattern of
  // stream 0, with a template read raised in the same cycle. The transmit reset begins in the
  // cycle after the write response. The clearing write has a template read beside it and a
  // start raised in the first cycle after its response.
  task ctrl_tx_trial(int trial, ref int cut_frames);
    string label = $sformatf("[tx-reset] trial %0d", trial);
    longint unsigned raised = plan_start[4] / WORD_BYTES + longint'(2 * trial);
    longint unsigned recorded = raised + 1;  // cycle of the first recorded word
    longint unsigned response;
    longint unsigned write_cycle;
    longint unsigned read_cycle;
    longint unsigned key;
    bit [31:0] data;
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    int first;
    int open;
    int ended;
    int unsigned matched_before = env.tx_sb.matched;

    // set in traffic, with the read beside it performed after it
    aborts.frames = {};
    wait_cycle_start(raised);
    env.bus.random_timing = 0;
    fork
      record_words(60);
      access_pair(REG_CTRL, 1, TEMPLATE_BASE, write_resp, read_resp, data, write_cycle, read_cycle);
    join
    env.bus.random_timing = 1;
    response = env.bus.last_write_resp_cycle;
    tb_report::check(write_resp == RESP_OKAY, $sformatf(
                     "%s: CTRL write answered %0d", label, write_resp));
    tb_report::check(read_cycle == write_cycle && read_resp == RESP_SLVERR, $sformatf(
                     "%s: template read accepted in cycle %0d with the write in %0d answered %0d",
                     label,
                     read_cycle,
                     write_cycle,
                     read_resp
                     ));

    // the frame runs on through the response, and the reset begins in the cycle after it
    first = int'(response + 1 - recorded);
    open  = frame_open_after(response);
    ended = frames_ended_by(response);
    for (int i = 0; i < first; i++) begin
      bit [255:0] want_data;
      bit [ 31:0] want_ctrl;
      model_word(recorded + longint'(i), want_data, want_ctrl);
      if (want_data != word_data[i] || want_ctrl != word_ctrl[i]) begin
        tb_report::error($sformatf(
                         "%s: word of cycle %0d, before the reset, is %s, model ctrl 0x%08x data 0x%064x",
                         label,
                         recorded + longint'(i),
                         word_text(
                             i
                         ),
                         want_ctrl,
                         want_data
                         ));
        break;
      end
    end
    check_reset_words(first, open, label);
    if (open >= 0) begin
      check_cut_frame(open, response, label);
      env.model.counter[PC_TX_FRAMES]++;
      env.model.counter[PC_TX_BYTES] += plan[open].len;
      env.model.an.tx_frame(plan[open].len, plan_start[open] / WORD_BYTES);
      cut_frames++;
    end
    tb_report::check(env.tx_sb.matched - matched_before == ended, $sformatf(
                     "%s: %0d frames ended before the reset, model %0d",
                     label,
                     env.tx_sb.matched - matched_before,
                     ended
                     ));
    $display("%s: write accepted in cycle %0d, response in %0d, %s", label, write_cycle, response,
             (open >= 0) ? "frame cut" : "no frame open");
    env.regs.check_read(REG_STATUS, 2, 32'h6, "STATUS with TX_RESET");

    // clear, with a start in the first cycle after the response
    env.tx_sb.expected = {};
    env.tx_sb.reset_port();
    key = env.safe_start_key(600);
    env.regs.set_start_key(key);
    env.bus.random_timing = 0;
    fork
      begin
        env.bus.write(REG_CTRL, 0, 4'hF, write_resp, 1);
        write_cycle = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
            env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
        response = env.bus.last_write_resp_cycle;
        env.regs.write(REG_STREAM_CMD, {15'd0, 1'b0, 6'd0, 2'(STREAM_OP_START), 8'd0}, RESP_OKAY,
                       1);
      end
      begin
        env.bus.read(TEMPLATE_BASE, data, read_resp, 1);
        read_cycle = env.bus.last_read_addr_cycle;
      end
    join
    env.bus.random_timing = 1;
    tb_report::check(write_resp == RESP_OKAY, $sformatf(
                     "%s: clearing write answered %0d", label, write_resp));
    tb_report::check(
        read_cycle == write_cycle && read_resp == RESP_OKAY && data == env.template_words[0],
        $sformatf(
        "%s: template read accepted in cycle %0d with the clearing write in %0d answered %0d with 0x%08x",
        label,
        read_cycle,
        write_cycle,
        read_resp,
        data
        ));
    tb_report::check(env.bus.last_write_addr_cycle == response + 1, $sformatf(
                     "%s: start raised in cycle %0d accepted in cycle %0d",
                     label,
                     response + 1,
                     env.bus.last_write_addr_cycle
                     ));
    plan = {};
    env.model.plan_stream(0, key, 200, plan);
    place_plan();
    foreach (plan[j]) env.tx_sb.expected.push_back(plan[j]);
  endtask

  // RX_RESET with a result read beside each write. The clearing write is raised in cycle q and
  // answered in cycle q + 4, the first cycle whose receive word is decoded. A frame that starts
  // in column 3 of the cycle before is discarded (trial 0), and one from column 0 of that cycle
  // is decoded (trial 1).
  task ctrl_rx_trial(int trial);
    string label = $sformatf("[rx-reset] trial %0d", trial);
    longint unsigned write_cycle;
    longint unsigned read_cycle;
    longint unsigned planned;
    longint unsigned response;
    bit [31:0] data;
    bit [1:0] write_resp;
    bit [1:0] read_resp;

    env.bus.random_timing = 0;
    access_pair(REG_CTRL, 2, env.regs.result_addr(9, R_FILL), write_resp, read_resp, data,
                write_cycle, read_cycle);
    tb_report::check(write_resp == RESP_OKAY, $sformatf(
                     "%s: CTRL write answered %0d", label, write_resp));
    tb_report::check(read_cycle == write_cycle && read_resp == RESP_SLVERR, $sformatf(
                     "%s: result read accepted in cycle %0d with the write in %0d answered %0d",
                     label,
                     read_cycle,
                     write_cycle,
                     read_resp
                     ));
    env.regs.read(REG_CAP_STATUS, data, RESP_SLVERR);
    env.regs.check_read(REG_STATUS, 4, 32'h6, "STATUS with RX_RESET");
    env.model.rx_state_clear();
    env.model.an.rx_reset(env.model.an_first_seq);
    env.cap.rx_reset();
    env.wait_cycles(30);

    // the clearing write is raised in the cycle that begins now
    planned = vif.cyc + 1 + 4;
    if (trial == 0) begin
      inject(128, 9, 1, 4 * (planned - 1) + 3);
      env.rx_recording = 0;
    end else inject(128, 9, 1, 4 * planned);
    fork
      begin
        env.bus.write(REG_CTRL, 0, 4'hF, write_resp, 1);
        write_cycle = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
            env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
        response = env.bus.last_write_resp_cycle;
        env.rx_recording = 1;
      end
      begin
        env.bus.read(env.regs.result_addr(9, R_FILL), data, read_resp, 1);
        read_cycle = env.bus.last_read_addr_cycle;
      end
    join
    env.bus.random_timing = 1;
    tb_report::check(response == planned, $sformatf(
                     "%s: clearing write accepted in cycle %0d answered in cycle %0d, expected %0d",
                     label,
                     write_cycle,
                     response,
                     planned
                     ));
    tb_report::check(read_cycle == write_cycle && read_resp == RESP_OKAY && data[6:0] == 7'd64,
                     $sformatf(
                     "%s: result read accepted in cycle %0d with the clearing write in %0d answered %0d with A %0d",
                     label,
                     read_cycle,
                     write_cycle,
                     read_resp,
                     data[6:0]
                     ));
    env.regs.check_read(REG_CAP_STATUS, 0, '1, "CAP_STATUS right after RX_RESET", 1);
    while (env.channel.busy()) env.wait_cycles(1);
    env.wait_cycles(100);
    tb_report::check(env.channel.sent[$].cycle == ((trial == 0) ? planned - 1 : planned), $sformatf(
                     "setup: frame after RX_RESET placed in cycle %0d", env.channel.sent[$].cycle));
    env.check_port_counters();
    env.check_stream_results(9);
  endtask

  task test_ctrl_timing();
    int cut_frames = 0;
    env.loop_on = 0;
    env.tx_mon.sinks.push_back(aborts);
    base.setup_traffic();
    start_plan(base.fixed_gap_cfg(100, 12, 0, 0, 0), 200);
    for (int trial = 0; trial < 8; trial++) ctrl_tx_trial(trial, cut_frames);
    tb_report::check(cut_frames > 0 && cut_frames < 8, $sformatf(
                     "setup: %0d of 8 resets cut a frame, both outcomes wanted", cut_frames));

    // a last reset ends the traffic, and the frame it cuts counts
    aborts.frames = {};
    wait_cycle_start(plan_start[6] / WORD_BYTES + 1);
    env.regs.write(REG_CTRL, 1);
    env.wait_cycles(40);
    if (aborts.frames.size() == 1) begin
      tb_tx_desc d = env.tx_sb.expected[0];
      env.model.counter[PC_TX_FRAMES]++;
      env.model.counter[PC_TX_BYTES] += d.len;
      env.model.an.tx_frame(d.len, aborts.frames[0].cycle);
    end
    env.tx_sb.expected = {};
    env.tx_sb.reset_port();
    env.regs.write(REG_CTRL, 0);
    env.wait_cycles(200);
    env.print_tx_summary();

    // a frame before the receive resets, then one per trial
    env.loop_on = 1;
    inject(128, 9, 0, 4 * (vif.cyc + 10));
    while (env.channel.busy()) env.wait_cycles(1);
    env.wait_cycles(40);
    for (int trial = 0; trial < 2; trial++) ctrl_rx_trial(trial);
    an_tests.check_port_hist(env.model.an.snap_hist, env.model.an.snap_hist, "after the resets");
  endtask
endclass
