// Environment: clocked loop, resets, programming helpers and end-of-test checks.
class tb_env;
  virtual tb_if vif;
  tb_axil bus;
  tb_regs regs;
  tb_tod_model tod;
  tb_model model;
  tb_tx_monitor tx_mon;
  tb_channel channel;
  tb_tx_scoreboard tx_sb;
  tb_cap_model cap;

  bit armed;
  bit loop_on;  // channel drives the receive port
  bit rx_recording;  // frames on the receive wire go to the model
  int unsigned rx_index;  // next channel frame for the model
  longint unsigned pending_rx_cycle;  // frames from this cycle on are seen by the analyzer
  int unsigned tracked_frames;
  bit [31:0] template_words[TEMPLATE_BYTES/4];
  string out_dir;

  function new(virtual tb_if vif);
    this.vif = vif;
    bus = new(vif);
    regs = new(bus, vif);
    tod = new();
    model = new(tod);
    tx_mon = new();
    channel = new();
    tx_sb = new(model);
    tx_sb.vif = vif;
    cap = new();
    tx_mon.sinks.push_back(tx_sb);
    tx_mon.sinks.push_back(channel);
    loop_on = 1;
    rx_recording = 1;
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = "build/tb";
  endfunction

  // CLOCKED LOOP
  // Works in the middle of every cycle: samples the transmit word and drives the receive word of
  // that cycle, so nothing depends on the order of events at the clock edge.
  task run();
    bit reset_before;
    vif.rx_data = {32{CH_IDLE}};
    vif.rx_ctrl = '1;
    vif.pps = 0;
    forever begin
      bit [255:0] data;
      bit [31:0] ctrl;
      bit in_reset;
      @(negedge vif.clk);
      in_reset = !vif.rst_n && reset_before;
      // the port is defined from the second cycle of the first reset on
      if (armed && ($isunknown(vif.tx_data) || $isunknown(vif.tx_ctrl)))
        tb_report::error($sformatf("[tx-mii] cycle %0d: unknown bits on the transmit port", vif.cyc
                         ));
      if (armed) tx_mon.sample(vif.cyc, vif.tx_data, vif.tx_ctrl, in_reset);
      if (!vif.rst_n) armed = 1;
      reset_before = !vif.rst_n;
      channel.raw_word(vif.cyc, vif.tx_data, vif.tx_ctrl);
      if (loop_on && vif.rst_n) begin
        channel.drive(vif.cyc, data, ctrl);
        vif.rx_data = data;
        vif.rx_ctrl = ctrl;
      end else begin
        vif.rx_data = {32{CH_IDLE}};
        vif.rx_ctrl = '1;
      end
      feed_model();
    end
  endtask

  // Hands frames on the receive wire to the model once their start has been sampled
  function void feed_model();
    while (rx_index < channel.sent.size()) begin
      tb_frame f = channel.sent[rx_index];
      bit tracked;
      int stream;
      if (rx_recording) begin
        model.receive(f, tracked, stream);
        model.an.rx_record(f, model.an_max_len, model.rx_state);
        if (tracked) tracked_frames++;
        cap.receive(f, model.verdict);
      end
      rx_index++;
    end
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  // RESETS
  // Returns at the edge that ends cycle 0, so a transfer started now is valid in cycle 1.
  task whole_reset(int cycles = 8);
    vif.rst_n <= 0;
    bus.idle_bus();
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1;
    model.whole_reset();
    cap.whole_reset();
    tx_mon.reset();
    channel.reset();
    tx_sb.reset_port();
    tx_sb.expected = {};
  endtask

  // TEMPLATES
  task load_templates(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_report::error($sformatf("template image %s is missing", path));
      return;
    end
    $fclose(fd);
    foreach (template_words[i]) template_words[i] = 0;
    $readmemh(path, template_words);
  endtask

  // Writes the first words of the template memory through the window
  task write_templates(int words);
    for (int i = 0; i < words; i++) begin
      regs.write(TEMPLATE_BASE + 20'(4 * i), template_words[i]);
      for (int b = 0; b < 4; b++) model.template_mem[4*i+b] = template_words[i][8*b+:8];
    end
  endtask

  // STREAMS
  task program_stream(int stream, tb_stream_cfg cfg);
    regs.write_stream(stream, cfg);
    model.cfg[stream] = cfg.copy();
  endtask

  task set_port_ipg(int ipg);
    regs.write(REG_PORT_IPG, ipg);
    model.port_ipg = ipg;
  endtask

  function longint unsigned now_stime();
    return (vif.cyc * WORD_BYTES) & STIME_MASK;
  endfunction

  // A start key that wins over the command time plus the lead
  function longint unsigned safe_start_key(int margin_cycles = 512);
    return (now_stime() + START_LEAD_BYTES + longint'(margin_cycles) * WORD_BYTES) & STIME_MASK;
  endfunction

  task start_stream(int stream, longint unsigned key);
    regs.set_start_key(key);
    regs.stream_cmd(stream, STREAM_OP_START);
  endtask

  task analyzer_config(bit [31:0] first_seq, int max_len, int sig_offset);
    regs.write(REG_AN_FIRST_SEQ, first_seq);
    regs.write(REG_AN_MAX_LEN, max_len);
    regs.write(REG_AN_SIG_OFFSET, sig_offset);
    regs.write(REG_CMD, CMD_AN_COMMIT);
    model.an.commit();
    model.an_first_seq = first_seq;
    model.an_max_len = max_len;
    model.an_sig_offset = sig_offset;
    channel.sig_offset = sig_offset;
    regs.write(REG_CMD, CMD_RX_STATE_CLEAR);
    model.rx_state_clear();
  endtask

  // Waits until every expected frame has left and the channel is empty
  task drain(int limit_cycles);
    int waited = 0;
    // With the loop off the channel still collects frames but never sends them.
    while ((tx_sb.expected.size() != 0 || (loop_on && channel.busy())) && waited < limit_cycles)
    begin
      if (tx_sb.expected.size() == 0) channel.flush_held();
      @(posedge vif.clk);
      waited++;
    end
    if (tx_sb.expected.size() == 0) channel.flush_held();
    tb_report::check(tx_sb.expected.size() == 0, $sformatf(
                     "[tx] %0d expected frames never left the port (%0d seen)",
                     tx_sb.expected.size(),
                     tx_sb.matched
                     ));
    // the decoder and analyzers finish the last record
    repeat (200) @(posedge vif.clk);
  endtask

  // END-OF-TEST CHECKS
  task check_port_counters(bit check_last_second = 1);
    bit [63:0] value[PC_COUNT];
    longint unsigned low[4];
    longint unsigned high[4];
    regs.snapshot_counters(value);
    model.an.take_snapshot(model.rx_state);
    for (int i = 0; i < PC_TX_FRAMES_LAST_SEC; i++) begin
      tb_port_counter_e index = tb_port_counter_e'(i);
      tb_report::check(
          value[i] == model.counter[i], $sformatf(
          "[counters] %s reads %0d, model %0d", index.name(), value[i], model.counter[i]));
    end
    if (model.csum_used) begin
      bit [63:0] skipped;
      regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_TX_CSUM_SKIP), skipped);
      tb_report::check(skipped == model.csum_skip, $sformatf(
                       "[counters] TX_CSUM_SKIP reads %0d, model %0d", skipped, model.csum_skip));
      $display("[counters] TX_CSUM_SKIP %0d, %0d transport checksums validated", skipped,
               tx_sb.csum_checked);
    end
    if (!check_last_second) return;

    // last-second counters, a range where a frame may be counted on either side of a tick
    if (!model.last_second.expected(tod, last_write_span(), low, high)) begin
      tb_report::error($sformatf("[counters] last-second counters not modelled: %s",
                                 model.last_second.problem));
      return;
    end
    for (int i = 0; i < 4; i++) begin
      tb_port_counter_e index = tb_port_counter_e'(PC_TX_FRAMES_LAST_SEC + i);
      bit [63:0] seen = value[PC_TX_FRAMES_LAST_SEC+i];
      tb_report::check(seen >= low[i] && seen <= high[i], $sformatf(
                       "[counters] %s reads %0d, model %0d to %0d", index.name(), seen, low[i],
                       high[i]));
      if (low[i] != high[i])
        $display("[counters] %s reads %0d, model %0d to %0d", index.name(), seen, low[i], high[i]);
    end
    $display(
        "[counters] tx %0d frames %0d bytes, rx %0d frames %0d bytes, fcs %0d sig %0d untracked %0d",
        value[PC_TX_FRAMES], value[PC_TX_BYTES], value[PC_RX_FRAMES], value[PC_RX_BYTES],
        value[PC_RX_FCS_ERR], value[PC_RX_SIG_ERR], value[PC_RX_UNTRACKED]);
  endtask

  // Cycles in which the last write may have acted: from its first handshake to its response
  function tb_last_second::span_t last_write_span();
    tb_last_second::span_t span;
    span.first = (bus.last_write_addr_cycle < bus.last_write_data_cycle) ?
        bus.last_write_addr_cycle : bus.last_write_data_cycle;
    span.last = bus.last_write_resp_cycle;
    return span;
  endfunction

  // Per-stream results are read from the snapshot
  task take_snapshot(bit [31:0] with_clears = 0);
    regs.write(REG_CMD, CMD_SNAPSHOT | with_clears);
    model.an.take_snapshot(model.rx_state);
  endtask

  task read_result(int stream, int word, int words, output bit [63:0] value);
    bit [31:0] low;
    bit [31:0] high;
    regs.read(regs.result_addr(stream, word), low);
    high = 0;
    if (words == 2) regs.read(regs.result_addr(stream, word + 1), high);
    value = {high, low};
  endtask

  task compare_result(int stream, string name, int word, int words, bit [63:0] expected,
                      bit [63:0] mask);
    bit [63:0] value;
    read_result(stream, word, words, value);
    tb_report::check((value & mask) == (expected & mask), $sformatf(
                     "[results] stream %0d %s reads 0x%0h, model 0x%0h",
                     stream,
                     name,
                     value & mask,
                     expected & mask
                     ));
  endtask

  // full: every word; otherwise sequence counters, COUNT, LAT_MIN and LAT_MAX
  task check_stream_results(int stream, bit full = 1);
    if (model.an.stale) take_snapshot();
    compare_stream(stream, model.an.snap[stream], full);
  endtask

  // Results and, with full, the latency histogram of the snapshot against a model state
  task compare_stream(int stream, tb_rx_state st, bit full = 1);
    bit [63:0] m48 = 64'hFFFF_FFFF_FFFF;
    bit [63:0] m40 = 64'hFF_FFFF_FFFF;
    // a stream without a record since its state clear reads the AN_FIRST_SEQ in force
    compare_result(stream, "EXPECTED", R_EXPECTED, 1, 64'(st.touched ? st.expected :
                                                          model.an_first_seq), 64'hFFFF_FFFF);
    compare_result(stream, "IN_ORDER", R_IN_ORDER, 2, 64'(st.in_order), m48);
    compare_result(stream, "LOST", R_LOST, 2, 64'(st.lost), m48);
    compare_result(stream, "COUNT", R_COUNT, 2, {st.range_err, 48'(st.count)}, '1);
    compare_result(stream, "LAT_MIN", R_LAT_MIN, 2, 64'(st.lat_min), m40);
    compare_result(stream, "LAT_MAX", R_LAT_MAX, 2, 64'(st.lat_max), m40);
    if (!full) return;
    compare_result(stream, "WINDOW", R_WINDOW, 2, st.window, '1);
    compare_result(stream, "A", R_FILL, 1, 64'(st.fill), 64'h7F);
    compare_result(stream, "REORDERED", R_REORDERED, 2, 64'(st.reordered), m48);
    compare_result(stream, "DUPLICATE", R_DUPLICATE, 2, 64'(st.duplicate), m48);
    compare_result(stream, "LATE", R_LATE, 2, 64'(st.late), m48);
    compare_result(stream, "reserved", 14, 2, 64'd0, '1);
    compare_result(stream, "LAT_SUM", R_LAT_SUM, 2, st.lat_sum, '1);
    compare_result(stream, "LAT_LAST", R_LAT_LAST, 2, 64'(st.lat_last), m40);
    compare_result(stream, "PDV_MIN", R_PDV_MIN, 2, 64'(st.pdv_min), m40);
    compare_result(stream, "PDV_MAX", R_PDV_MAX, 2, 64'(st.pdv_max), m40);
    compare_result(stream, "PDV_SUM", R_PDV_SUM, 2, st.pdv_sum, '1);
    compare_bins(stream, st);
  endtask

  task compare_bins(int stream, tb_rx_state st);
    for (int b = 0; b < 16; b++) begin
      bit [31:0] low;
      bit [31:0] high;
      regs.read(HIST_BASE + 20'(stream * STREAM_STRIDE + 8 * b), low);
      regs.read(HIST_BASE + 20'(stream * STREAM_STRIDE + 8 * b + 4), high);
      tb_report::check({high, low} == 64'(st.hist[b]), $sformatf(
                       "[results] stream %0d latency bin %0d reads 0x%0h, model 0x%0h",
                       stream,
                       b,
                       {high, low},
                       st.hist[b]
                       ));
    end
  endtask

  // Every frame a stream sent is counted once as in order, reordered or lost
  function void check_conservation(int stream, longint unsigned sent_frames);
    tb_rx_state st = model.rx_state[stream];
    longint unsigned total = longint'(st.in_order) + longint'(st.reordered) + longint'(st.lost);
    tb_report::check(total == sent_frames, $sformatf(
                     "[model] stream %0d: in order %0d + reordered %0d + lost %0d != sent %0d",
                     stream,
                     st.in_order,
                     st.reordered,
                     st.lost,
                     sent_frames
                     ));
  endfunction

  function void print_tx_summary();
    $display("[tx] frames %0d, start errors %0d, byte errors %0d, crc errors %0d, early %0d",
             tx_sb.matched, tx_sb.start_errors, tx_sb.byte_errors, tx_sb.crc_errors, tx_sb.early);
    if (model.csum_used)
      $display(
          "[tx] transport checksums validated %0d, failed %0d, skipped and counted %0d",
          tx_sb.csum_checked,
          tx_sb.csum_errors,
          model.csum_skip
      );
    $display(
        "[tx] launches on a free port %0d, largest error %0d bytes (%0.2f ns), largest DIC %0d",
        tx_sb.free_launches, tx_sb.max_free_error, real'(tx_sb.max_free_error) * 0.08,
        tx_sb.dic_max);
    $display("[tx] monitor: %0d frames, %0d aborted, %0d rule errors", tx_mon.frames,
             tx_mon.aborted, tx_mon.rule_errors);
  endfunction
endclass
