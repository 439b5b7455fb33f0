// Top-level capture tests, selected by +TEST=name through tb_tests.

// CHANNEL WITH PLANNED FAULTS
// Applies one named fault to the transmit frame of a given index, on top of the set rates.
class tb_cap_channel extends tb_channel;
  typedef enum int {
    FAULT_DROP,
    FAULT_DUPLICATE,
    FAULT_REORDER,
    FAULT_CORRUPT,
    FAULT_TRUNCATE,
    FAULT_CODE_ERROR,
    FAULT_SKEW,
    FAULT_UNTRACK,
    FAULT_PARK
  } fault_e;

  fault_e planned[int unsigned];

  // Index counted from the next frame the channel takes
  function void plan(int unsigned tx_index, fault_e kind);
    planned[tx_seen+tx_index] = kind;
  endfunction

  virtual function void put(tb_frame f);
    int rates[8];
    if (f.aborted || !planned.exists(tx_seen)) begin
      super.put(f);
      return;
    end
    rates = '{
        drop_permille,
        duplicate_permille,
        reorder_permille,
        corrupt_permille,
        truncate_permille,
        code_error_permille,
        skew_permille,
        untrack_permille
    };
    set_rates(0, 0, 0, 0);
    truncate_permille = 0;
    code_error_permille = 0;
    skew_permille = 0;
    untrack_permille = 0;
    case (planned[tx_seen])
      FAULT_DROP: drop_permille = 1000;
      FAULT_DUPLICATE: duplicate_permille = 1000;
      FAULT_REORDER: reorder_permille = 1000;
      FAULT_CORRUPT: corrupt_permille = 1000;
      FAULT_TRUNCATE: truncate_permille = 1000;
      FAULT_CODE_ERROR: code_error_permille = 1000;
      FAULT_SKEW: skew_permille = 1000;
      FAULT_UNTRACK: untrack_permille = 1000;
      default: park_next = 1;
    endcase
    super.put(f);
    set_rates(rates[0], rates[1], rates[2], rates[3]);
    truncate_permille = rates[4];
    code_error_permille = rates[5];
    skew_permille = rates[6];
    untrack_permille = rates[7];
  endfunction
endclass

class tb_cap_tests;
  tb_env env;
  virtual tb_if vif;
  tb_cap_channel channel;
  tb_cap_model cap;
  string template_path;
  int unsigned ring_reads;
  int unsigned max_ring_latency;
  int unsigned crossing_matches;  // matching trigger records whose pattern spans two receive words

  function new(tb_env env, virtual tb_if vif, string template_path);
    this.env = env;
    this.vif = vif;
    this.template_path = template_path;
    cap = env.cap;
    channel = new();
    channel.delay_columns = env.channel.delay_columns;
    env.channel = channel;
    env.tx_mon.sinks[1] = channel;
  endfunction

  task run(string name);
    case (name)
      "cap_regs": test_regs();
      "cap_classes": test_classes();
      "cap_match": test_match();
      "cap_depth": test_depth();
      "cap_wrap": test_wrap();
      "cap_slice": test_slice();
      "cap_line_rate": test_line_rate();
      "cap_reset_rx": test_reset_rx();
      "cap_burst": test_burst();
      "cap_runt_second": test_runt_second();
      "cap_runt_burst": test_runt_burst();
      default: tb_report::error($sformatf("unknown capture test %s", name));
    endcase
    $display("[cap] %0d cycles, %0d ring reads", vif.cyc, ring_reads);
  endtask

  // A check of the model's own prediction, shown even past the error limit
  function void expect_model(bit condition, string message);
    if (condition) return;
    $display("[cap] model: %s", message);
    tb_report::error(message);
  endfunction

  // SETUP
  task setup(int max_len = 9216, bit [31:0] first_seq = 0);
    env.load_templates(template_path);
    env.write_templates(64);
    env.analyzer_config(first_seq, max_len, 0);
  endtask

  function tb_stream_cfg stream_cfg(int length, int gap, int repeat_count, bit [31:0] first_seq = 0,
                                    int last_length = 0, int length_step = 0);
    tb_stream_cfg c = new();
    c.set_fixed_gap(length, gap);
    c.word[W_REPEAT] = repeat_count;
    c.word[W_FIRST_SEQ] = first_seq;
    if (length_step != 0) begin
      c.word[W_GEN_CTRL][5:4] = 1;
      c.word[W_LEN_B] = last_length;
      c.word[W_LEN_STEP] = length_step;
    end
    c.set_builder(1, 1, 0, 0, 42, 0, 31'h0);
    return c;
  endfunction

  // Programs one stream, starts it and plans its frames for the transmit scoreboard
  task send(int stream, tb_stream_cfg c, int frames);
    tb_tx_desc plan[$];
    longint unsigned key;
    env.program_stream(stream, c);
    env.regs.commit_streams();
    key = env.safe_start_key();
    env.model.plan_stream(stream, key, frames, plan);
    foreach (plan[i]) env.tx_sb.expected.push_back(plan[i]);
    env.start_stream(stream, key);
  endtask

  // Every frame sent and delivered, every record completed
  task settle(int limit_cycles = 400000);
    env.drain(limit_cycles);
    env.wait_cycles(100);
  endtask

  // CAPTURE REGISTERS
  task configure(int slice, int pre, int post, bit [9:0] trig_mask, int match_offset = 0);
    env.regs.write(REG_CAP_SLICE, slice);
    env.regs.write(REG_CAP_PRE, pre);
    env.regs.write(REG_CAP_POST, post);
    env.regs.write(REG_CAP_TRIG_MASK, 32'(trig_mask));
    env.regs.write(REG_CAP_MATCH_OFFSET, match_offset);
    cap.reg_slice = 14'(slice);
    cap.reg_pre = 11'(pre);
    cap.reg_post = 12'(post);
    cap.reg_trig_mask = trig_mask;
    cap.reg_match_offset = 14'(match_offset);
  endtask

  task set_pattern(byte unsigned data[16], byte unsigned mask[16]);
    for (int w = 0; w < 4; w++) begin
      env.regs.write(REG_CAP_MATCH_DATA + 20'(4 * w), {
                     data[4*w+3], data[4*w+2], data[4*w+1], data[4*w]});
      env.regs.write(REG_CAP_MATCH_MASK + 20'(4 * w), {
                     mask[4*w+3], mask[4*w+2], mask[4*w+1], mask[4*w]});
    end
    cap.reg_match_data = data;
    cap.reg_match_mask = mask;
  endtask

  task command(bit [31:0] value);
    env.regs.write(REG_CAP_CMD, value);
    cap.command(value);
  endtask

  // A command in traffic: the channel pauses between frames until every record has completed
  task quiet_command(bit [31:0] value);
    while (env.channel.out_data.size() != 0) env.wait_cycles(1);
    env.loop_on = 0;
    env.wait_cycles(80);
    command(value);
    env.loop_on = 1;
  endtask

  // STATUS AGAINST THE MODEL
  task check_status(string label);
    bit [31:0] expected_status = cap.status();
    env.regs.check_read(REG_CAP_STATUS, expected_status, 32'hF, {label, ": CAP_STATUS"});
    env.regs.check_read(REG_CAP_RECORDS, cap.records, '1, {label, ": CAP_RECORDS"});
    env.regs.check_read(REG_CAP_WRITE_POS, 32'(cap.write_pos), 32'hFFFF, {label, ": CAP_WRITE_POS"
                        });
    env.regs.check_read(REG_CAP_SKIP_WORD, cap.skip_word, '1, {label, ": CAP_SKIP_WORD"});
    env.regs.check_read(REG_CAP_SKIP_BUSY, cap.skip_busy, '1, {label, ": CAP_SKIP_BUSY"});
    if (cap.triggered) begin
      env.regs.check_read(REG_CAP_TRIG_POS, 32'(cap.trig_pos), 32'hFFFF, {label, ": CAP_TRIG_POS"});
      env.regs.check_read(REG_CAP_TRIG_INDEX, cap.trig_index, '1, {label, ": CAP_TRIG_INDEX"});
    end
    if (cap.triggered || cap.stopped)
      env.regs.check_read(REG_CAP_FIRST_POS, 32'(cap.first_pos()), 32'hFFFF, {
                          label, ": CAP_FIRST_POS"});
    $display("[cap] %s: status 0x%0h, %0d records, trigger record %0d at %0d, first %0d, write %0d",
             label, expected_status, cap.records, cap.triggered ? int'(cap.trig_index) : -1,
             cap.trig_pos, cap.first_pos(), cap.write_pos);
  endtask

  // One ring word through the window, with its answer time
  task read_ring_word(int offset, output bit [31:0] data);
    longint unsigned latency;
    env.regs.read(CAP_RING_BASE + 20'(offset & 16'hFFFC), data);
    cap.ring_read(env.bus.last_read_addr_cycle);
    latency = env.bus.last_read_resp_cycle - env.bus.last_read_addr_cycle;
    if (!env.bus.random_timing && latency > max_ring_latency) max_ring_latency = int'(latency);
    ring_reads++;
  endtask

  // Kept records through the window: header, slice and padding against the model
  task check_ring(string label, bit quick_bus = 1, int first = -1);
    int errors = 0;
    bit saved_timing = env.bus.random_timing;
    if (first < 0) first = cap.first_index();
    env.bus.random_timing = !quick_bus;
    for (int r = first; r < int'(cap.records); r++) begin
      tb_cap_record record = cap.history[r];
      for (int w = 0; w < record.size / 4; w++) begin
        bit [31:0] seen;
        bit [31:0] expected;
        for (int b = 0; b < 4; b++) expected[8*b+:8] = record.data[4*w+b];
        read_ring_word((record.pos + 4 * w) % CAP_RING_BYTES, seen);
        if (seen != expected) begin
          errors++;
          if (errors <= 8)
            tb_report::error($sformatf(
                             "[cap] %s: record %0d (length %0d, stored %0d at %0d) byte %0d reads 0x%08x, model 0x%08x",
                             label,
                             r,
                             record.length,
                             record.stored,
                             record.pos,
                             4 * w,
                             seen,
                             expected
                             ));
        end
      end
    end
    env.bus.random_timing = saved_timing;
    $display("[cap] %s: %0d records %0d to %0d read through the window, %0d words differ", label,
             int'(cap.records) - first, first, int'(cap.records) - 1, errors);
  endtask

  // While the capture runs and every record has completed: the newest records that fit
  task check_running_ring(string label);
    int first = int'(cap.records);
    int bytes = 0;
    while (first > 0 && bytes + cap.history[first-1].size <= CAP_SAFE_BYTES) begin
      first--;
      bytes += cap.history[first].size;
    end
    check_ring({label, " while running"}, 0, first);
  endtask

  // STOP while frames arrive: records of frames that ended 64 cycles before the acceptance are
  // kept, records of frames that end after the response are not
  task stop_in_traffic(string label);
    longint unsigned accepted;
    longint unsigned response;
    int lower = 0;
    int upper = 0;
    bit [31:0] seen;
    env.regs.write(REG_CAP_CMD, CAP_CMD_STOP);
    accepted = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
        env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
    response = env.bus.last_write_resp_cycle;
    for (int r = 0; r < int'(cap.records); r++) begin
      if (cap.end_cycle(r) + 64 <= accepted) lower = r + 1;
      if (cap.end_cycle(r) <= response) upper = r + 1;
    end
    env.wait_cycles(100);
    env.regs.read(REG_CAP_RECORDS, seen);
    tb_report::check(int'(seen) >= lower && int'(seen) <= upper, $sformatf(
                     "[cap] %s: %0d records kept, %0d to %0d allowed", label, seen, lower, upper));
    $display("[cap] %s: STOP accepted in cycle %0d kept %0d records (%0d to %0d allowed)", label,
             accepted, seen, lower, upper);
    cap.stop_after((int'(seen) < upper) ? seen : upper);
  endtask

  task check_stopped_ring(string label);
    expect_model(cap.stopped, {label, ": the capture did not stop"});
    check_status(label);
    check_ring(label);
  endtask

  // The same where the bounds leave frames open: every frame written or counted once, the
  // counts within the bounds, and the kept records walked by their stamps
  task check_stopped_open(string label);
    bit [31:0] records;
    bit [31:0] skipped_word;
    bit [31:0] busy;
    int kept;
    expect_model(cap.stopped, {label, ": the capture did not stop"});
    env.regs.read(REG_CAP_RECORDS, records);
    env.regs.read(REG_CAP_SKIP_WORD, skipped_word);
    env.regs.read(REG_CAP_SKIP_BUSY, busy);
    $display("[cap] %s: %0d records, %0d skipped, model %0d to %0d skipped of %0d frames", label,
             records, busy, cap.skip_busy, cap.skip_busy + cap.unsure, cap.records + cap.skip_busy);
    tb_report::check(skipped_word == 0, $sformatf("[cap] %s: CAP_SKIP_WORD reads %0d", label,
                                                  skipped_word));
    tb_report::check(records + busy == cap.records + cap.skip_busy, $sformatf(
                     "[cap] %s: %0d records and %0d skipped of %0d frames", label, records, busy,
                     cap.records + cap.skip_busy));
    tb_report::check(busy >= cap.skip_busy && busy <= cap.skip_busy + cap.unsure, $sformatf(
                     "[cap] %s: CAP_SKIP_BUSY %0d, model %0d to %0d", label, busy, cap.skip_busy,
                     cap.skip_busy + cap.unsure));
    kept = (int'(records) < int'(cap.reg_pre)) ? int'(records) : int'(cap.reg_pre);
    check_ring_by_stamp(label, kept);
  endtask

  // Kept records walked from CAP_FIRST_POS when the model cannot know which frames were
  // skipped: each is found in the model by its receive stamp and compared whole
  task check_ring_by_stamp(string label, int expected_records);
    bit [31:0] first;
    bit [31:0] write;
    int pos;
    int previous = -1;
    int found = 0;
    int errors = 0;
    bit saved_timing = env.bus.random_timing;
    env.bus.random_timing = 0;
    env.regs.read(REG_CAP_FIRST_POS, first);
    env.regs.read(REG_CAP_WRITE_POS, write);
    pos = int'(first[15:0]);
    while (pos != int'(write[15:0]) && found < expected_records + 1 && errors == 0) begin
      bit [31:0] header[4];
      int r;
      for (int w = 0; w < 4; w++) read_ring_word((pos + 4 * w) % CAP_RING_BYTES, header[w]);
      r = previous + 1;
      while (r < int'(cap.records) && !(cap.history[r].header[0] == header[0] &&
                                        cap.history[r].header[1] == header[1] &&
                                        cap.history[r].header[3] == header[3]))
      r++;
      // only frames the bounds leave open may be missing between two kept records
      if (previous >= 0)
        for (int m = previous + 1; m < r && m < int'(cap.records); m++)
          if (!cap.history[m].maybe) begin
            errors++;
            tb_report::error($sformatf(
                             "[cap] %s: frame %0d (stamp %0d.%09d) must be kept but is not in the ring",
                             label,
                             m,
                             cap.history[m].header[0],
                             cap.history[m].header[1]
                             ));
          end
      if (r >= int'(cap.records)) begin
        errors++;
        tb_report::error($sformatf(
                         "[cap] %s: record at %0d (stamp %0d.%09d) is no frame of the model after record %0d",
                         label,
                         pos,
                         header[0],
                         header[1],
                         previous
                         ));
        break;
      end
      for (int w = 4; w < cap.history[r].size / 4; w++) begin
        bit [31:0] seen;
        bit [31:0] expected;
        for (int b = 0; b < 4; b++) expected[8*b+:8] = cap.history[r].data[4*w+b];
        read_ring_word((pos + 4 * w) % CAP_RING_BYTES, seen);
        if (seen != expected) begin
          errors++;
          tb_report::error($sformatf(
                           "[cap] %s: frame %0d at %0d byte %0d reads 0x%08x, model 0x%08x",
                           label,
                           r,
                           pos,
                           4 * w,
                           seen,
                           expected
                           ));
        end
      end
      tb_report::check(header[2] == cap.history[r].header[2], $sformatf(
                       "[cap] %s: frame %0d word 8 reads 0x%08x, model 0x%08x",
                       label,
                       r,
                       header[2],
                       cap.history[r].header[2]
                       ));
      pos = (pos + cap.history[r].size) % CAP_RING_BYTES;
      previous = r;
      found++;
    end
    env.bus.random_timing = saved_timing;
    tb_report::check(found == expected_records, $sformatf(
                     "[cap] %s: %0d records walked, %0d kept", label, found, expected_records));
    $display("[cap] %s: %0d records walked from CAP_FIRST_POS, %0d differ", label, found, errors);
  endtask

  // Whole records kept by the spec for this depth and the longest frame
  function int kept_bytes(int max_length);
    return (int'(cap.reg_pre) + int'(cap.reg_post) + 2) * cap.max_record_bytes(max_length);
  endfunction

  // 1. REGISTERS
  task test_regs();
    bit [31:0] data;
    bit [19:0] config_addrs[] = '{
        REG_CAP_SLICE,
        REG_CAP_PRE,
        REG_CAP_POST,
        REG_CAP_TRIG_MASK,
        REG_CAP_MATCH_OFFSET,
        REG_CAP_MATCH_DATA,
        REG_CAP_MATCH_DATA + 4,
        REG_CAP_MATCH_DATA + 8,
        REG_CAP_MATCH_DATA + 12,
        REG_CAP_MATCH_MASK,
        REG_CAP_MATCH_MASK + 4,
        REG_CAP_MATCH_MASK + 8,
        REG_CAP_MATCH_MASK + 12
    };
    bit [31:0] config_masks[] = '{
        32'h3FFF,
        32'h7FF,
        32'hFFF,
        32'h3FF,
        32'h3FFF,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1
    };
    bit [19:0] read_only[] = '{
        REG_CAP_STATUS,
        REG_CAP_TRIG_POS,
        REG_CAP_FIRST_POS,
        REG_CAP_WRITE_POS,
        REG_CAP_RECORDS,
        REG_CAP_TRIG_INDEX,
        REG_CAP_SKIP_WORD,
        REG_CAP_SKIP_BUSY
    };
    bit [19:0] unmapped[] = '{20'h0021C, 20'h0025C, 20'h00260, 20'h002FC};
    bit [31:0] written[13];

    // reset values, write-only command, read-only status
    env.regs.check_read(REG_CAP_SLICE, 16383, 32'h3FFF, "CAP_SLICE after reset", 1);
    env.regs.check_read(REG_CAP_CMD, 0, '1, "CAP_CMD");
    foreach (config_addrs[i])
      if (i > 0) env.regs.check_read(config_addrs[i], 0, config_masks[i], "capture configuration");
    foreach (read_only[i]) begin
      env.regs.check_read(read_only[i], 0, '1, "capture status after reset");
      env.regs.write(read_only[i], 32'h1234_5678, RESP_SLVERR);
    end
    foreach (unmapped[i]) begin
      env.regs.read(unmapped[i], data, RESP_SLVERR);
      env.regs.write(unmapped[i], 32'h1, RESP_SLVERR);
    end
    env.regs.write(CAP_RING_BASE, 32'h55, RESP_SLVERR);
    env.regs.write(CAP_RING_BASE + 20'hFFFC, 32'h55, RESP_SLVERR);
    env.regs.read(CAP_RING_BASE + 20'h2, data, RESP_SLVERR);
    env.regs.read(CAP_RING_BASE + 20'hFFFC, data);

    // read back
    foreach (config_addrs[i]) begin
      written[i] = $urandom;
      env.regs.write(config_addrs[i], written[i]);
    end
    foreach (config_addrs[i])
      env.regs.check_read(config_addrs[i], written[i], config_masks[i], "capture configuration");

    // commands while idle change nothing
    command(CAP_CMD_STOP);
    command(CAP_CMD_TRIGGER);
    env.regs.check_read(REG_CAP_STATUS, 0, '1, "CAP_STATUS after STOP and TRIGGER while idle");

    // ARM with STOP and TRIGGER: the ARM alone acts
    configure(64, 0, 0, 0);
    command(CAP_CMD_ARM | CAP_CMD_STOP | CAP_CMD_TRIGGER);
    env.regs.check_read(REG_CAP_STATUS, CAP_ARMED, '1,
                        "CAP_STATUS after ARM with STOP and TRIGGER");
    command(CAP_CMD_STOP);
    check_status("STOP without records");

    // receive-path reset keeps the configuration and clears the status
    env.regs.write(REG_CTRL, 2);
    env.regs.read(REG_CAP_STATUS, data, RESP_SLVERR);
    env.regs.read(REG_CAP_SLICE, data, RESP_SLVERR);
    env.regs.read(CAP_RING_BASE, data, RESP_SLVERR);
    env.regs.write(REG_CAP_CMD, CAP_CMD_ARM, RESP_SLVERR);
    env.regs.write(REG_CTRL, 0);
    cap.rx_reset();
    env.regs.check_read(REG_CAP_STATUS, 0, '1, "CAP_STATUS right after RX_RESET", 1);
    env.regs.check_read(REG_CAP_SLICE, 64, 32'h3FFF, "CAP_SLICE after RX_RESET");
    foreach (read_only[i])
      env.regs.check_read(read_only[i], 0, '1, "capture status after RX_RESET");
  endtask

  // 2. EACH TRIGGER CLASS ALONE
  // Faults of every kind sit in the traffic; only the selected class may trigger.
  task test_classes();
    int slices[] = '{0, 8, 61, 256, 16383};
    int frames = 160;
    setup(1000);
    for (int c = CAP_TRIG_FCS; c <= CAP_TRIG_LAT_RANGE; c++) begin
      tb_cap_class_e class_id = tb_cap_class_e'(c);
      tb_cap_channel::fault_e kinds[] = '{
          tb_cap_channel::FAULT_CORRUPT,
          tb_cap_channel::FAULT_TRUNCATE,
          tb_cap_channel::FAULT_DROP,
          tb_cap_channel::FAULT_CODE_ERROR,
          tb_cap_channel::FAULT_DROP,
          tb_cap_channel::FAULT_DUPLICATE,
          tb_cap_channel::FAULT_REORDER,
          tb_cap_channel::FAULT_PARK,
          tb_cap_channel::FAULT_SKEW
      };
      int slice = slices[c%slices.size()];
      int pre = $urandom_range(1, 8);
      int post = $urandom_range(0, 8);
      int fault_index = pre + $urandom_range(4, 30);
      int park_index = -1;
      int unsigned sent_before;
      string label = class_id.name();
      env.analyzer_config(0, 1000, 0);
      channel.planned.delete();
      configure(slice, pre, post, 10'(1 << c));
      if (kept_bytes(1100) > CAP_SAFE_BYTES) configure(slice, 4, 4, 10'(1 << c));

      // the selected fault ahead of PRE, at the trigger and later; others around them
      if (class_id != CAP_TRIG_OVERSIZE && class_id != CAP_TRIG_LATE) begin
        channel.plan(0, kinds[c]);
        channel.plan(fault_index, kinds[c]);
        channel.plan(fault_index + 20, kinds[c]);
      end
      if (class_id == CAP_TRIG_LATE) begin
        park_index = fault_index - 70 > 0 ? fault_index - 70 : 1;
        channel.plan(park_index, tb_cap_channel::FAULT_PARK);
      end
      channel.plan(fault_index + 11, tb_cap_channel::FAULT_UNTRACK);
      for (int k = 0; k < kinds.size(); k++) begin
        int index = 2 + 3 * k;
        if (k != c && kinds[k] != kinds[c] && kinds[k] != tb_cap_channel::FAULT_PARK &&
            index != park_index)
          channel.plan(index, kinds[k]);
      end

      command(CAP_CMD_ARM);
      sent_before = env.tx_sb.matched;
      send(0, stream_cfg(64, 400, frames, 0, 1100, 97), frames);
      if (class_id == CAP_TRIG_LATE) begin
        while (env.tx_sb.matched < sent_before + park_index + 72) env.wait_cycles(1);
        channel.release_parked();
      end
      settle();
      expect_model(cap.triggered, $sformatf("%s: the model never triggered", label));
      if (cap.triggered)
        expect_model(cap.history[cap.trig_index].classes[c], $sformatf(
                     "%s: model trigger record lacks its class", label));
      check_stopped_ring(label);
    end
    env.print_tx_summary();
    $display("[cap] records per class: %p, per SEQ value: %p", cap.class_records, cap.seq_records);
    for (int c = CAP_TRIG_FCS; c <= CAP_TRIG_LAT_RANGE; c++)
      expect_model(cap.class_records[c] != 0, $sformatf("no record of class %0d", c));
    expect_model(cap.seq_records[SEQ_UNTRACKED] != 0, "no untracked record");
  endtask

  // 3. FIELD MATCH
  // 200-byte frames, signature 24 bytes from the end: sequence in bytes 186 to 189
  task test_match();
    int offsets[] = '{174, 177, 179, 181, 184, 187, 189};
    int length = 200;
    int frames = 70;
    setup();
    foreach (offsets[n]) begin
      byte unsigned data[16];
      byte unsigned mask[16];
      int offset = offsets[n];
      int pre = $urandom_range(0, 8);
      int post = $urandom_range(0, 8);
      int target = pre + $urandom_range(1, 40);
      bit [31:0] first_seq = 32'h0102_0300 + 32'(n);
      bit [31:0] seq = first_seq + 32'(target);
      string label = $sformatf("match at %0d", offset);
      env.analyzer_config(first_seq, 9216, 0);
      for (int i = 0; i < 16; i++) begin
        int b = offset + i;
        byte unsigned value;
        byte unsigned bits;
        bits = 8'($urandom);
        if (b >= 186 && b <= 189) begin
          value = seq[8*(189-b)+:8];
          bits  = 8'hFF;
        end else if (b == 190 || b == 191) value = (b == 190) ? 8'h56 : 8'h54;
        else if (b >= 42 && b < 176) value = 8'(b);
        else bits = 0;  // stamp, CRC and FCS
        if (b >= length) bits = 0;
        mask[i] = bits;
        data[i] = (value & bits) | (8'($urandom) & ~bits);
      end
      // a pattern byte past the frame never matches
      if (n == offsets.size() - 1) mask[15] = 8'h01;
      set_pattern(data, mask);
      configure((n % 2) ? 64 : 16383, pre, post, 10'h200, offset);
      command(CAP_CMD_ARM);
      send(0, stream_cfg(length, 300, frames, first_seq), frames);
      settle();
      if (n == offsets.size() - 1) begin
        expect_model(!cap.triggered, "a pattern past the frame matched");
        check_status({label, " past the frame"});
        command(CAP_CMD_STOP);
      end else begin
        expect_model(
            cap.triggered && cap.trig_index == target, $sformatf(
            "%s: trigger record %0d, frame %0d carries the pattern", label, cap.trig_index, target
            ));
        if (pattern_crosses_word(target, offset)) crossing_matches++;
      end
      check_stopped_ring(label);
    end
    // an all-zero mask matches every frame, so record PRE triggers
    begin
      byte unsigned zeros[16];
      foreach (zeros[i]) zeros[i] = 0;
      set_pattern(zeros, zeros);
      configure(64, 3, 2, 10'h200, 100);
      command(CAP_CMD_ARM);
      send(0, stream_cfg(length, 300, 10), 10);
      settle();
      expect_model(cap.triggered && cap.trig_index == 3, "an all-zero mask did not trigger at PRE");
      check_stopped_ring("all-zero mask");
    end
    $display("[cap] %0d trigger records with the pattern across two receive words",
             crossing_matches);
    expect_model(crossing_matches >= 2, "too few patterns crossed a receive word");
  endtask

  // The frame of record r: its pattern bytes span two receive words
  function bit pattern_crosses_word(int r, int offset);
    tb_cap_record record = cap.history[r];
    longint first = longint'(record.cycle) * WORD_BYTES + 8 * record.column + 8 + offset;
    return first / WORD_BYTES != (first + 15) / WORD_BYTES;
  endfunction

  // 4. PRE- AND POST-TRIGGER DEPTHS
  // Host triggers between bursts: the next record, or record PRE when fewer came first
  task test_depth();
    int pre_depths [] = '{0, 3, 8, 20, 0, 2, 6};
    int post_depths[] = '{0, 4, 2, 30, 5, 50, 0};
    int first_burst[] = '{5, 10, 3, 40, 0, 5, 15};
    setup();
    foreach (pre_depths[n]) begin
      int second = (n == 5) ? 20 : pre_depths[n] + post_depths[n] + 6;
      string label = $sformatf("PRE %0d POST %0d", pre_depths[n], post_depths[n]);
      configure(n % 2 ? 100 : 16383, pre_depths[n], post_depths[n], 0);
      command(CAP_CMD_ARM);
      if (first_burst[n] != 0) begin
        send(0, stream_cfg(64, 200, first_burst[n], 0, 300, 37), first_burst[n]);
        settle();
      end
      if (n == 6) begin
        // no trigger: STOP keeps the last PRE records
        command(CAP_CMD_STOP);
        check_stopped_ring(label);
        command(CAP_CMD_TRIGGER);
        check_status({label, " TRIGGER after the stop"});
        continue;
      end
      command(CAP_CMD_TRIGGER);
      check_status({label, " trigger pending"});
      check_running_ring(label);
      send(1, stream_cfg(64, 200, second, 32'h100, 300, 37), second);
      settle();
      if (n == 5) begin
        // STOP in the post-trigger records
        expect_model(!cap.stopped, "stopped before its POST records");
        check_status({label, " before the STOP"});
        command(CAP_CMD_TRIGGER);
        check_status({label, " TRIGGER after the trigger"});
        command(CAP_CMD_STOP);
      end
      check_stopped_ring(label);
      command(CAP_CMD_TRIGGER);
      command(CAP_CMD_STOP);
      check_status({label, " TRIGGER and STOP after the stop"});
    end

    // STOP after the trigger, before the post-trigger records: records T - PRE to the last
    // that completed are kept
    configure(64, 10, 100, 0);
    command(CAP_CMD_ARM);
    send(0, stream_cfg(64, 200, 50, 0, 300, 37), 50);
    settle();
    command(CAP_CMD_TRIGGER);
    send(1, stream_cfg(64, 200, 21, 32'h100, 300, 37), 21);
    settle();
    expect_model(cap.triggered && cap.trig_index == 50 && cap.records == 71,
                 "STOP after the trigger: trigger record not 50 or records not 71");
    command(CAP_CMD_STOP);
    check_stopped_ring("STOP after the trigger");

    // ARM while running restarts the ring
    configure(200, 5, 2, 0);
    command(CAP_CMD_ARM);
    send(0, stream_cfg(100, 200, 12, 0), 12);
    settle();
    check_status("before the second ARM");
    command(CAP_CMD_ARM);
    check_status("after the second ARM");
    send(0, stream_cfg(100, 200, 9, 0), 9);
    settle();
    command(CAP_CMD_TRIGGER);
    send(0, stream_cfg(100, 200, 4, 0), 4);
    settle();
    check_stopped_ring("after the second ARM");

    // ARM while frames arrive at line rate: frames that start after the response are captured,
    // frames that started before the acceptance are not
    begin
      longint unsigned accepted;
      longint unsigned response;
      bit [31:0] seen;
      int missed;
      int unsigned sent_before = env.tx_sb.matched;
      env.set_port_ipg(12);
      configure(16383, 60, 0, 0);
      send(0, stream_cfg(64, 12, 600), 600);
      while (env.tx_sb.matched < sent_before + 200) env.wait_cycles(1);
      cap.arm();
      env.regs.write(REG_CAP_CMD, CAP_CMD_ARM);
      accepted = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
          env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
      response = env.bus.last_write_resp_cycle;
      settle();
      command(CAP_CMD_STOP);
      env.regs.read(REG_CAP_RECORDS, seen);
      missed = int'(cap.records) - int'(seen);
      tb_report::check(
          missed >= 0 && missed <= int'(cap.records), $sformatf(
          "[cap] ARM in traffic: %0d records, the model took %0d frames", seen, cap.records));
      if (missed >= 0 && missed < int'(cap.records)) begin
        tb_report::check(missed == 0 || cap.history[missed-1].cycle <= response, $sformatf(
                         "[cap] ARM in traffic: a frame started in cycle %0d after the response in %0d is missing",
                         cap.history[missed-1].cycle,
                         response
                         ));
        tb_report::check(cap.history[missed].cycle >= accepted, $sformatf(
                         "[cap] ARM in traffic: a frame started in cycle %0d before the acceptance in %0d was captured",
                         cap.history[missed].cycle,
                         accepted
                         ));
        $display(
            "[cap] ARM accepted in cycle %0d, answered in %0d: first frame captured started in %0d",
            accepted, response, cap.history[missed].cycle);
        cap.drop_first(missed);
        check_stopped_ring("ARM in traffic");
      end
    end

    // TRIGGER while frames arrive at line rate: the trigger record is one that completes after
    // the command acts
    begin
      longint unsigned accepted;
      longint unsigned response;
      bit [31:0] seen;
      int lower = 0;
      int upper;
      configure(64, 100, 100, 0);
      command(CAP_CMD_ARM);
      send(0, stream_cfg(64, 12, 600), 600);
      while (cap.records < 250) env.wait_cycles(1);
      env.regs.write(REG_CAP_CMD, CAP_CMD_TRIGGER);
      accepted = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
          env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
      response = env.bus.last_write_resp_cycle;
      settle();
      upper = int'(cap.records);
      for (int r = int'(cap.records) - 1; r >= 0; r--) begin
        if (cap.end_cycle(r) + 64 <= accepted && lower == 0) lower = r + 1;
        if (cap.end_cycle(r) > response) upper = r;
      end
      env.regs.read(REG_CAP_TRIG_INDEX, seen);
      tb_report::check(
          int'(seen) >= lower && int'(seen) <= upper, $sformatf(
          "[cap] TRIGGER in traffic: trigger record %0d, %0d to %0d allowed", seen, lower, upper));
      $display("[cap] TRIGGER accepted in cycle %0d: trigger record %0d (%0d to %0d allowed)",
               accepted, seen, lower, upper);
      if (int'(seen) < int'(cap.records)) begin
        cap.trigger_at(seen);
        check_stopped_ring("TRIGGER in traffic");
      end
    end
  endtask

  // 5. RING WRAP
  // Triggers on the record across the ring end, on the record that starts at 0 after an
  // exact fill and on the record that ends the exact fill, at line rate for the small frames
  task test_wrap();
    setup();
    env.set_port_ipg(12);

    // 1,024-byte frames: record 63 spans offsets 65,520 to 66,559
    channel.planned.delete();
    channel.plan(63, tb_cap_channel::FAULT_CORRUPT);
    configure(16383, 8, 4, 10'h1);
    command(CAP_CMD_ARM);
    send(0, stream_cfg(1024, 12, 80), 80);
    settle();
    expect_model(cap.trig_index == 63 && cap.trig_pos == 65520, "trigger record not 63 at 65,520");
    check_stopped_ring("record across the end");

    // 112-byte frames: 128-byte records fill the ring exactly with record 511
    for (int n = 0; n < 2; n++) begin
      int target = 512 - n;
      string label = (n == 0) ? "record at 0 after an exact fill" : "record ending the ring";
      env.analyzer_config(0, 9216, 0);
      channel.planned.delete();
      channel.plan(target, tb_cap_channel::FAULT_CORRUPT);
      configure(16383, 40, n == 0 ? 20 : 0, 10'h1);
      command(CAP_CMD_ARM);
      send(0, stream_cfg(112, 12, 600), 600);
      settle();
      expect_model(cap.trig_index == target, $sformatf(
                   "%s: trigger record %0d", label, cap.trig_index));
      check_stopped_ring(label);
    end
    env.print_tx_summary();
  endtask

  // 6. SLICE LENGTHS
  // Header alone up to whole 9,216-byte frames, lengths 64 to 9,216 in steps of 1,144
  task test_slice();
    int slices[] = '{0, 1, 7, 8, 9, 60, 64, 65, 1500, 9215, 9216, 16383};
    int frames = 9;
    setup();
    foreach (slices[n]) begin
      int pre = (slices[n] < 1500) ? 9 : 3;
      string label = $sformatf("slice %0d", slices[n]);
      configure(slices[n], pre, 0, 0);
      while (pre > 1 && kept_bytes(
          9216
      ) > CAP_SAFE_BYTES) begin
        pre--;
        configure(slices[n], pre, 0, 0);
      end
      command(CAP_CMD_ARM);
      send(0, stream_cfg(64 + 1144 * (n % 3), 100, frames, 32'(100 * n), 9216, 1144), frames);
      settle();
      command(CAP_CMD_STOP);
      check_stopped_ring(label);
    end

    // whole 9,216-byte frames through a host trigger
    configure(9216, 1, 1, 0);
    command(CAP_CMD_ARM);
    command(CAP_CMD_TRIGGER);
    send(0, stream_cfg(9216, 100, 4), 4);
    settle();
    check_stopped_ring("9,216-byte frames");

    // the header alone at line rate with the largest PRE: 2,047 records before record 2,500
    begin
      byte unsigned data[16];
      byte unsigned mask[16];
      foreach (mask[i]) begin
        mask[i] = (i < 4) ? 8'hFF : 8'h00;
        data[i] = (i < 4) ? 8'(2500 >> (8 * (3 - i))) : 8'h00;
      end
      env.set_port_ipg(12);
      env.analyzer_config(0, 9216, 0);
      set_pattern(data, mask);
      configure(0, 2047, 1500, 10'h200, 50);
      command(CAP_CMD_ARM);
      send(0, stream_cfg(64, 12, 4200), 4200);
      settle();
      expect_model(cap.triggered && cap.trig_index == 2500 && cap.records == 4001,
                   "largest PRE: trigger record not 2,500 or records not 4,001");
      check_stopped_ring("largest PRE, header alone");
    end
    env.print_tx_summary();
  endtask

  // 7. LINE RATE
  // 64-byte frames back to back at the 12-byte gap with the full slice; ring reads meanwhile
  task test_line_rate();
    int frames;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 2000;
    setup();
    env.set_port_ipg(12);
    for (int phase = 0; phase < 4; phase++) begin
      bit reading = 1;
      int target = frames / 2;
      string label = (phase == 0) ? "line rate, STOP" : (phase == 1) ? "line rate, match" :
          (phase == 2) ? "line rate with errors" : "line rate, STOP in traffic";
      if (phase != 1) configure(16383, 300, 0, 0);
      else begin
        byte unsigned data[16];
        byte unsigned mask[16];
        foreach (mask[i]) begin
          mask[i] = (i < 4) ? 8'hFF : 8'h00;
          data[i] = (i < 4) ? 8'(target >> (8 * (3 - i))) : 8'($urandom);
        end
        env.analyzer_config(0, 9216, 0);
        set_pattern(data, mask);
        configure(16383, 100, 150, 10'h200, 50);
      end
      // short frames ended by an error character, some second in their receive word
      env.channel.code_error_permille = (phase == 2) ? 150 : 0;
      env.channel.truncate_permille = (phase == 2) ? 50 : 0;
      env.channel.corrupt_permille = (phase == 2) ? 30 : 0;
      command(CAP_CMD_ARM);
      send(0, stream_cfg(64, 12, frames), frames);
      fork
        begin
          while (reading) begin
            bit [31:0] data;
            read_ring_word(8 * $urandom_range(8191), data);
          end
        end
        begin
          if (phase == 3) begin
            while (cap.records < frames * 9 / 20) env.wait_cycles(1);
            stop_in_traffic(label);
          end
          settle(frames * 8 + 20000);
          reading = 0;
        end
      join
      if (phase == 0 || phase == 2) begin
        expect_model(!cap.triggered, "triggered without a class");
        command(CAP_CMD_STOP);
      end
      expect_model(cap.wrapped, $sformatf("%s: the ring never wrapped", label));
      if (cap.unsure == 0) check_stopped_ring(label);
      else check_stopped_open(label);
      if (phase == 0)
        expect_model(cap.records == frames && cap.skip_word == 0, $sformatf(
                     "%0d records of %0d frames at line rate", cap.records, frames));
      if (phase == 2) begin
        $display("[cap] %0d code errors, %0d runts, %0d frames second in their word",
                 env.channel.code_errors, env.channel.truncated, cap.second_in_word);
        expect_model(cap.second_in_word != 0, "no frame ended second in its receive word");
      end
    end
    env.print_tx_summary();
    $display("[cap] %0d ring reads, longest answer %0d cycles", ring_reads, max_ring_latency);
    tb_report::check(max_ring_latency <= 8, "[cap] a ring read took more than 8 cycles");
  endtask

  // 8. RUNTS BACK TO BACK
  // The channel holds 600 runts and then sends them with one column between frames.
  // Frames that find 28 records held are counted; the rest equal the model.
  task test_burst();
    bit [31:0] busy;
    bit [31:0] seen;
    bit [31:0] skipped;
    int unsigned sent_before;
    setup();
    env.set_port_ipg(12);
    configure(16383, 500, 0, 0);
    command(CAP_CMD_ARM);
    env.loop_on = 0;
    env.channel.truncate_permille = 1000;
    sent_before = env.tx_sb.matched;
    send(0, stream_cfg(64, 12, 600), 600);
    while (env.tx_sb.matched < sent_before + 600) env.wait_cycles(1);
    env.channel.truncate_permille = 0;
    env.loop_on = 1;
    settle();
    command(CAP_CMD_STOP);
    env.regs.read(REG_CAP_SKIP_BUSY, busy);
    $display(
        "[cap] %0d runts back to back, %0d frames since ARM, %0d skipped for a full header queue",
        env.channel.truncated, cap.records, busy);
    if (busy == 0) check_stopped_ring("runts back to back");
    else begin
      // every frame is written or counted once
      env.regs.read(REG_CAP_RECORDS, seen);
      env.regs.read(REG_CAP_SKIP_WORD, skipped);
      tb_report::check(seen + skipped + busy == cap.records + cap.skip_busy, $sformatf(
                       "[cap] runts back to back: %0d records + %0d + %0d skipped, %0d frames",
                       seen,
                       skipped,
                       busy,
                       cap.records + cap.skip_busy
                       ));
      tb_report::check(skipped == 0, $sformatf("[cap] CAP_SKIP_WORD reads %0d", skipped));
      tb_report::check(busy >= cap.skip_busy && busy <= cap.skip_busy + cap.unsure, $sformatf(
                       "[cap] runts back to back: CAP_SKIP_BUSY %0d, model %0d to %0d",
                       busy,
                       cap.skip_busy,
                       cap.skip_busy + cap.unsure
                       ));
      check_ring_by_stamp("runts back to back", (seen < 500) ? int'(seen) : 500);
    end
    env.print_tx_summary();
  endtask

  // 9. RECEIVE-PATH RESET MID-CAPTURE
  task test_reset_rx();
    bit [31:0] data;
    setup();
    configure(128, 10, 5, 0);
    command(CAP_CMD_ARM);
    send(0, stream_cfg(100, 500, 400), 400);
    while (cap.records < 40) env.wait_cycles(1);

    // between two frames, so the model knows every frame the decoder took
    while (env.channel.out_data.size() != 0) env.wait_cycles(1);
    env.loop_on = 0;
    env.wait_cycles(80);
    check_status("before RX_RESET");
    check_running_ring("before RX_RESET");
    env.regs.write(REG_CTRL, 2);
    env.regs.read(REG_CAP_STATUS, data, RESP_SLVERR);
    env.regs.read(CAP_RING_BASE + 20'h100, data, RESP_SLVERR);
    env.regs.write(REG_CAP_CMD, CAP_CMD_TRIGGER, RESP_SLVERR);
    env.regs.write(REG_CTRL, 0);
    env.regs.check_read(REG_CAP_STATUS, 0, '1, "CAP_STATUS in the first cycle after RX_RESET", 1);
    env.model.rx_state_clear();
    cap.rx_reset();
    check_status("after RX_RESET");
    env.regs.check_read(REG_CAP_PRE, 10, 32'h7FF, "CAP_PRE after RX_RESET");
    env.wait_cycles(8);

    // capture again on the rest of the stream
    command(CAP_CMD_ARM);
    env.loop_on = 1;
    while (cap.records < 20) env.wait_cycles(1);
    quiet_command(CAP_CMD_TRIGGER);
    settle();
    check_stopped_ring("after RX_RESET");
    env.check_port_counters();

    // the reset in the middle of a 9,216-byte frame: that frame is discarded and not counted,
    // and the frame before it ended more than 16 cycles earlier
    configure(256, 2, 2, 0);
    command(CAP_CMD_ARM);
    send(1, stream_cfg(9216, 100, 12), 12);
    while (cap.records < 4 || env.channel.out_data.size() > 8500 ||
           env.channel.out_data.size() < 8000)
      env.wait_cycles(1);
    begin
      tb_frame cut = env.channel.sent[$];
      env.regs.write(REG_CTRL, 2);
      tb_report::check(env.channel.out_data.size() > 100, "[cap] the frame ended before RX_RESET");
      env.regs.read(CAP_RING_BASE, data, RESP_SLVERR);
      env.regs.write(REG_CTRL, 0);
      env.regs.check_read(REG_CAP_RECORDS, 0, '1, "CAP_RECORDS in the first cycle after RX_RESET",
                          1);
      env.model.counter[PC_RX_FRAMES]--;
      env.model.counter[PC_RX_BYTES] -= cut.data.size();
      env.model.last_second.drop_newest_record();
      env.model.rx_state_clear();
      cap.rx_reset();
    end
    check_status("after RX_RESET in a frame");
    command(CAP_CMD_ARM);
    command(CAP_CMD_TRIGGER);
    settle();
    check_stopped_ring("after RX_RESET in a frame");
    env.print_tx_summary();
    env.check_port_counters();
  endtask

  // FRAMES PLACED BY THE TEST
  // A frame for the receive wire at the first free column from column on, which the
  // channel sends in the order given
  function void inject(int length, longint unsigned column, bit good_fcs = 1, bit cut = 0,
                       bit error_end = 0);
    tb_frame f = new();
    f.data = new[length];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    if (good_fcs && length >= 4) tb_model::put_fcs(f.data, 0);
    f.cut = cut;
    f.code_error = cut || error_end;
    f.start = column;
    env.channel.pending.push_back(f);
  endfunction

  // First column of a word far enough ahead that the channel has not passed it
  function longint unsigned word_ahead(int cycles);
    return 4 * (vif.cyc + longint'(cycles));
  endfunction

  task wait_channel_idle(int extra_cycles = 100);
    while (env.channel.busy()) env.wait_cycles(1);
    env.wait_cycles(extra_cycles);
  endtask

  // 10. RUNT TRIGGER ON A RUNT THAT ENDS SECOND IN ITS WORD
  // A 64-byte frame ends in column 0 or 1 of a word and a runt starts right after it and ends
  // in the same word. The runt trigger must fire on that runt, and its record with the
  // TRIGGER bit must be in the ring.
  task test_runt_second();
    int lengths[4] = '{15, 1, 7, 0};
    int end_columns[4] = '{0, 0, 1, 1};
    bit error_ends[4] = '{0, 0, 1, 1};
    setup();
    foreach (lengths[round]) begin
      longint unsigned column;
      int trigger_length = lengths[round];
      string label = $sformatf("runt of %0d bytes after a frame ending in column %0d",
                               trigger_length, end_columns[round]);
      bit [31:0] header2;
      bit [31:0] trig_pos;
      configure(64, 4, 3, 10'(1 << CAP_TRIG_RUNT));
      quiet_command(CAP_CMD_ARM);

      // four frames ahead of PRE, then pairs of a 64-byte frame and a runt in its last word
      column = word_ahead(40);
      for (int i = 0; i < 4; i++) begin
        inject(64 + 8 * i, column);
        column += 20;
      end
      for (int pair = 0; pair < 6; pair++) begin
        // a frame of 64 bytes takes nine columns and its terminate is in the tenth
        longint unsigned first = 4 * (column / 4 + 1) + longint'(end_columns[round]) + 3;
        inject(64, first);
        inject(trigger_length, first + 10, 0, 0, error_ends[round]);
        column = first + 40;
      end
      wait_channel_idle();

      expect_model(cap.triggered, {label, ": the model did not trigger"});
      if (!cap.triggered) continue;
      expect_model(cap.history[cap.trig_index].length == trigger_length &&
                   cap.trig_index == 5, $sformatf(
                   "%s: the model triggered on record %0d of %0d bytes", label, cap.trig_index,
                   cap.history[cap.trig_index].length));
      expect_model(cap.second_in_word >= 2 * (round + 1), $sformatf(
                   "%s: %0d runts ended second in their word", label, cap.second_in_word));
      check_stopped_ring(label);

      // the trigger record itself, read at CAP_TRIG_POS
      env.regs.read(REG_CAP_TRIG_POS, trig_pos);
      read_ring_word(int'(trig_pos[15:0]) + 8, header2);
      tb_report::check(header2[30] && int'(header2[13:0]) == trigger_length, $sformatf(
                       "[cap] %s: record at CAP_TRIG_POS %0d has word 8 0x%08x", label,
                       trig_pos[15:0], header2));
    end
    env.check_port_counters();
  endtask

  // 11. MINIMUM RUNTS AT THE DECODER'S HIGHEST RATE
  // Bursts after quiet periods: empty frames cut by a start in every column (four a cycle),
  // empty frames ended by an error character (two a cycle), 8-byte runts ended by an error
  // character, and 64-byte frames at the least spacing. Each frame is written or counted
  // once; a frame is surely skipped or surely kept where the hold bounds say so, and the
  // ring holds exactly the kept frames.
  task test_runt_burst();
    int burst_frames[4] = '{400, 300, 200, 100};
    bit [31:0] records;
    bit [31:0] skipped_word;
    bit [31:0] busy;
    int unsigned total = 0;
    setup();
    configure(32, 2047, 0, 0);
    quiet_command(CAP_CMD_ARM);
    foreach (burst_frames[burst]) begin
      longint unsigned column = word_ahead(40);
      int unsigned first_record = cap.records;
      int unsigned skipped_before = cap.skip_busy;
      int unsigned unsure_before = cap.unsure;
      for (int i = 0; i < burst_frames[burst]; i++) begin
        case (burst)
          0: inject(0, column + longint'(i), 0, 1);
          1: inject(0, column + longint'(2 * i), 0, 0, 1);
          2: inject(8, column + longint'(3 * i), 0, 0, 1);
          default: inject(64, column + longint'(10 * i));
        endcase
      end
      total += burst_frames[burst];
      wait_channel_idle(200);
      $display("[cap] burst %0d: %0d frames, %0d surely kept, %0d open, %0d surely skipped", burst,
               burst_frames[burst], cap.records - first_record - (cap.unsure - unsure_before),
               cap.unsure - unsure_before, cap.skip_busy - skipped_before);

      // the specification's bounds, as the model applies them
      if (burst == 0) begin
        for (int r = 0; r < 28; r++)
          expect_model(!cap.history[first_record+r].maybe, $sformatf(
                       "burst frame %0d may be skipped", r));
        // frames 28 to 47 start within 11 words of the end of frame 0
        expect_model(cap.skip_busy - skipped_before >= 20, $sformatf(
                     "only %0d frames of the cut burst surely skipped", cap.skip_busy -
                     skipped_before));
      end
      if (burst == 3) begin
        expect_model(cap.skip_busy == skipped_before, "a 64-byte frame is surely skipped");
        for (int r = first_record; r < int'(cap.records); r++)
          expect_model(!cap.history[r].maybe, $sformatf("64-byte frame %0d may be skipped", r));
      end
    end
    quiet_command(CAP_CMD_STOP);

    // every frame written or counted once, within the bounds
    env.regs.read(REG_CAP_RECORDS, records);
    env.regs.read(REG_CAP_SKIP_WORD, skipped_word);
    env.regs.read(REG_CAP_SKIP_BUSY, busy);
    $display("[cap] %0d frames: %0d records, %0d skipped (model %0d to %0d)", total, records, busy,
             cap.skip_busy, cap.skip_busy + cap.unsure);
    expect_model(cap.records + cap.skip_busy == total, "the model lost a frame");
    tb_report::check(skipped_word == 0, $sformatf("[cap] CAP_SKIP_WORD reads %0d", skipped_word));
    tb_report::check(records + busy == total, $sformatf(
                     "[cap] %0d records and %0d skipped of %0d frames", records, busy, total));
    tb_report::check(busy >= cap.skip_busy && busy <= cap.skip_busy + cap.unsure, $sformatf(
                     "[cap] CAP_SKIP_BUSY %0d, model %0d to %0d", busy, cap.skip_busy,
                     cap.skip_busy + cap.unsure));
    if (cap.unsure == 0) check_stopped_ring("runts at the highest rate");
    else check_ring_by_stamp("runts at the highest rate", int'(records));
    env.check_port_counters();
  endtask
endclass
