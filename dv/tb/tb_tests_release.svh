// Release tests of register rules, resets, time-of-day commands, sequence edges and repeat counts.

// CHANNEL WITH PLANNED EDITS
// A held frame or a copy goes out right after the frame named for it, and every signature can
// be given one receive stream number.
class tb_edit_channel extends tb_channel;
  typedef enum int {
    EDIT_DROP,
    EDIT_HOLD,
    EDIT_COPY,
    EDIT_STAMP_BACK,  // transmit stamp moved back by stamp_back_ns
    EDIT_LAST_NS,  // one second back, nanoseconds 999,999,999
    EDIT_OVER_NS  // one second back, nanoseconds 10^9
  } edit_e;

  edit_e edit[int unsigned];
  int unsigned release_after[int unsigned];
  longint unsigned stamp_back_ns[int unsigned];
  tb_frame waiting[int unsigned][$];
  int stream_number = -1;  // signature stream written into every frame, -1 keeps it

  // Indices of the plan count from the next frame the channel takes
  function void plan_drop(int unsigned index);
    edit[tx_seen+index] = EDIT_DROP;
  endfunction

  function void plan_hold(int unsigned index, int unsigned after);
    edit[tx_seen+index] = EDIT_HOLD;
    release_after[tx_seen+index] = tx_seen + after;
  endfunction

  function void plan_copy(int unsigned index, int unsigned after);
    edit[tx_seen+index] = EDIT_COPY;
    release_after[tx_seen+index] = tx_seen + after;
  endfunction

  function void plan_stamp(int unsigned index, edit_e kind, longint unsigned back_ns = 0);
    edit[tx_seen+index] = kind;
    stamp_back_ns[tx_seen+index] = back_ns;
  endfunction

  // Moves a planned stamp and gives the signature its stream number
  function void relabel(tb_frame f, int unsigned index);
    bit stamp = edit.exists(index) && edit[index] >= EDIT_STAMP_BACK;
    int pos;
    bit [31:0] sec;
    bit [31:0] ns;
    bit [15:0] stream;
    longint unsigned total;
    if (!stamp && stream_number < 0) return;
    pos = signature_at(f);
    if (pos < 0) return;
    sec = {f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]};
    ns = {f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]};
    stream = (stream_number < 0) ? {f.data[pos+8], f.data[pos+9]} : 16'(stream_number);
    if (stamp) begin
      case (edit[index])
        EDIT_STAMP_BACK: begin
          total = longint'(sec) * NS_PER_SEC + longint'(ns) - stamp_back_ns[index];
          sec = 32'(total / NS_PER_SEC);
          ns = 32'(total % NS_PER_SEC);
        end
        EDIT_LAST_NS: begin
          sec = sec - 1;
          ns  = 32'd999_999_999;
        end
        default: begin
          sec = sec - 1;
          ns  = 32'd1_000_000_000;
        end
      endcase
    end
    rewrite_signature(f, pos, sec, ns, stream, {
                      f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]});
  endfunction

  // Fault rates stay zero, so the base class queues exactly this one frame
  virtual function void put(tb_frame f);
    int unsigned index;
    if (f.aborted) return;
    index = tx_seen;
    super.put(f);
    relabel(pending[$], index);
    if (edit.exists(index)) begin
      case (edit[index])
        EDIT_DROP: begin
          void'(pending.pop_back());
          dropped++;
        end
        EDIT_HOLD: begin
          tb_frame g = pending.pop_back();
          g.reordered = 1;
          waiting[release_after[index]].push_back(g);
          reordered++;
        end
        EDIT_COPY: begin
          tb_frame g = pending[$].copy();
          g.duplicated = 1;
          waiting[release_after[index]].push_back(g);
          duplicated++;
        end
        default: skewed++;
      endcase
    end
    if (waiting.exists(index)) begin
      tb_frame released[$] = waiting[index];
      foreach (released[i]) pending.push_back(released[i]);
      waiting.delete(index);
    end
  endfunction
endclass

class tb_tests_release;
  tb_tests base;
  tb_tests_an an_tests;
  tb_env env;
  virtual tb_if vif;

  function new(tb_tests base);
    this.base = base;
    an_tests = new(base);
    env = base.env;
    vif = base.vif;
  endfunction

  task run(string name, output bit known);
    known = 1;
    case (name)
      "reg_access": test_reg_access();
      "reset_values": test_reset_values();
      "tod_commands": test_tod_commands();
      "an_first_seq": test_an_first_seq();
      "seq_edges": test_seq_edges();
      "repeat_edges": test_repeat_edges();
      "payload_lengths": test_payload_lengths();
      "pps_access": test_pps_access();
      "an_config_commit": test_an_config_commit();
      default: begin
        tb_tests_reset reset_tests = new(base);
        reset_tests.run(name, known);
      end
    endcase
  endtask

  // HELPERS
  function bit [19:0] table_addr(int stream, int word, bit extension = 0);
    bit [19:0] window = extension ? STREAM_EXT_BASE : STREAM_TABLE_BASE;
    return window + 20'(stream * STREAM_STRIDE + 4 * word);
  endfunction

  // A refused write: SLVERR, and the location keeps what it read before
  task refused_write(bit [19:0] addr, bit [31:0] data, bit [3:0] strobes, string name);
    bit [31:0] previous;
    bit [ 1:0] resp;
    env.regs.read(addr & ~20'h3, previous);
    env.bus.write(addr, data, strobes, resp);
    tb_report::check(
        resp == RESP_SLVERR, $sformatf(
        "%s: write 0x%05x strobes 0x%0h answered %0d, expected SLVERR", name, addr, strobes, resp));
    env.regs.check_read(addr & ~20'h3, previous, '1, {name, " after a refused write"});
  endtask

  task read_status_bit(int index, bit expected, string name);
    env.regs.check_read(REG_STATUS, 32'(expected) << index, 32'(1) << index, name);
  endtask

  // Starts streams at their keys and hands their frames to the scoreboard
  task send(int streams[$], longint unsigned keys[$], int counts[$]);
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
  endtask

  task commit_first_seq(bit [31:0] first_seq);
    env.regs.write(REG_AN_FIRST_SEQ, first_seq);
    env.regs.write(REG_CMD, CMD_AN_COMMIT);
    env.model.an.commit();
    env.model.an_first_seq = first_seq;
  endtask

  // 1. REGISTER ACCESS RULES
  task test_reg_access();
    bit [31:0] data;
    bit [31:0] row[32];
    bit [31:0] ext_row[32];
    bit [19:0] read_only[$];
    bit [31:0] slew_accepted[4] = '{32'h1000_0000, 32'hF000_0000, 32'h0FFF_FFFF, 32'hFFFF_FFFF};
    bit [31:0] slew_refused[5] = '{
        32'h1000_0001,
        32'hEFFF_FFFF,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h2000_0000
    };
    int stream = 200;
    env.loop_on = 0;
    base.setup_traffic();

    // read-only locations that the smoke test leaves out
    read_only = '{
        REG_PPS_NS,
        REG_PPS_FRAC,
        REG_ABS_SKIP_COUNT,
        REG_PORT_COUNTERS + 20'h4,
        REG_PORT_COUNTERS + 20'h7C,
        RESULTS_BASE + 20'(1023 * STREAM_STRIDE + 4 * 31),
        HIST_BASE + 20'(1023 * STREAM_STRIDE + 4 * 31)
    };
    for (int w = 1; w < 8; w++) read_only.push_back(REG_STREAM_RUNNING + 20'(4 * w));
    foreach (read_only[i]) refused_write(read_only[i], 32'hA5A5_5A5A, 4'hF, "read-only location");

    // TOD_SLEW_FRAC takes -2^28 to 2^28 only
    foreach (slew_accepted[i]) begin
      env.regs.write(REG_TOD_SLEW_FRAC, slew_accepted[i]);
      env.regs.check_read(REG_TOD_SLEW_FRAC, slew_accepted[i], '1, "TOD_SLEW_FRAC accepted");
      foreach (slew_refused[k])
      refused_write(REG_TOD_SLEW_FRAC, slew_refused[k], 4'hF, "TOD_SLEW_FRAC out of range");
    end
    env.regs.write(REG_TOD_SLEW_FRAC, 0);
    env.regs.check_read(REG_TOD_STATUS, 0, 32'h1, "SLEW_ACTIVE after TOD_SLEW_FRAC writes");
    base.check_tod_reads();

    // every word of the stream table keeps all 32 bits, extension words included
    foreach (row[w]) begin
      row[w] = $urandom;
      ext_row[w] = $urandom;
      env.regs.write(table_addr(stream, w), row[w]);
      env.regs.write(table_addr(stream, w, 1), ext_row[w]);
    end
    foreach (row[w]) begin
      env.regs.check_read(table_addr(stream, w), row[w], '1, $sformatf("stream word %0d", w));
      env.regs.check_read(table_addr(stream, w, 1), ext_row[w], '1, $sformatf(
                          "stream extension word %0d", w));
    end

    // misaligned addresses and partial strobes in every writable window
    env.regs.write(TEMPLATE_BASE + 20'h7D0, 32'hCAFE_F00D);
    refused_write(table_addr(stream, 4) + 1, 32'h1234, 4'hF, "stream table, misaligned");
    refused_write(table_addr(stream, 4), 32'h1234, 4'h3, "stream table, partial strobe");
    refused_write(table_addr(stream, 3, 1) + 2, 32'h1234, 4'hF, "extension, misaligned");
    refused_write(table_addr(stream, 3, 1), 32'h1234, 4'hE, "extension, partial strobe");
    refused_write(TEMPLATE_BASE + 20'h7D0 + 3, 32'h1234, 4'hF, "template, misaligned");
    refused_write(TEMPLATE_BASE + 20'h7D0, 32'h1234, 4'h1, "template, partial strobe");
    refused_write(REG_AN_MAX_LEN + 2, 32'd100, 4'hF, "AN_MAX_LEN, misaligned");
    refused_write(REG_AN_MAX_LEN, 32'd100, 4'h3, "AN_MAX_LEN, partial strobe");
    refused_write(REG_MIX_LEN + 20'h4, 32'd100, 4'h7, "MIX_LEN_1, partial strobe");
    refused_write(REG_CAP_PRE, 32'd5, 4'hE, "CAP_PRE, partial strobe");
    env.regs.read(table_addr(stream, 4) + 2, data, RESP_SLVERR);
    env.regs.read(table_addr(stream, 3, 1) + 1, data, RESP_SLVERR);
    env.regs.read(TEMPLATE_BASE + 20'h7D0 + 1, data, RESP_SLVERR);
    env.regs.read(RESULTS_BASE + 20'h6, data, RESP_SLVERR);

    // ACTIVE_BANK flips at every commit, and the new shadow is a copy of the new active bank
    read_status_bit(3, 0, "ACTIVE_BANK after reset");
    env.regs.write(REG_MIX_LEN + 20'h8, 333);
    env.regs.commit_streams();
    read_status_bit(3, 1, "ACTIVE_BANK after the first commit");
    row[W_REPEAT] = 32'hC0DE_0009;
    env.regs.write(table_addr(stream, W_REPEAT), row[W_REPEAT]);
    ext_row[5] = 32'h0BAD_0005;
    env.regs.write(table_addr(stream, 5, 1), ext_row[5]);
    env.regs.commit_streams();
    read_status_bit(3, 0, "ACTIVE_BANK after the second commit");
    env.regs.commit_streams();
    read_status_bit(3, 1, "ACTIVE_BANK after the third commit");
    foreach (row[w]) begin
      env.regs.check_read(table_addr(stream, w), row[w], '1, $sformatf(
                          "stream word %0d after three commits", w));
      env.regs.check_read(table_addr(stream, w, 1), ext_row[w], '1, $sformatf(
                          "stream extension word %0d after three commits", w));
    end
    env.regs.check_read(REG_MIX_LEN + 20'h8, 333, 32'h3FFF, "MIX_LEN_2 after three commits");

    // STREAM_CMD with OP 0 or 3 is answered OKAY and starts nothing
    for (int op = 0; op < 4; op += 3) begin
      env.regs.stream_cmd(stream, op);
      env.regs.stream_cmd(stream, op, 1);
    end
    env.wait_cycles(1500);
    for (int w = 0; w < 8; w++)
      env.regs.check_read(REG_STREAM_RUNNING + 20'(4 * w), 0, '1,
                          "STREAM_RUNNING after OP 0 and 3");
    tb_report::check(env.tx_mon.frames == 0, "frames after STREAM_CMD with OP 0 or 3");

    // ABS_SKIP_SELECT holds its stream number
    env.regs.check_read(REG_ABS_SKIP_SELECT, 0, 32'hFF, "ABS_SKIP_SELECT after reset");
    env.regs.write(REG_ABS_SKIP_SELECT, 32'hAB);
    env.regs.check_read(REG_ABS_SKIP_SELECT, 32'hAB, 32'hFF, "ABS_SKIP_SELECT");
    env.regs.check_read(REG_ABS_SKIP_COUNT, 0, '1, "ABS_SKIP_COUNT of an idle stream");

    // STREAM_CMD answers SLVERR to reads too while the transmit path is held in reset
    env.regs.write(REG_CTRL, 1);
    env.regs.read(REG_STREAM_CMD, data, RESP_SLVERR);
    env.regs.stream_cmd(stream, 0, 1, RESP_SLVERR);
    env.regs.check_read(table_addr(stream, W_REPEAT), row[W_REPEAT], '1,
                        "stream table while TX_RESET");
    env.regs.write(REG_CTRL, 0);
    env.regs.check_read(REG_STREAM_CMD, 0, '1, "STREAM_CMD right after TX_RESET", 1);
    env.regs.check_read(table_addr(stream, 5, 1), ext_row[5], '1, "extension word after TX_RESET");
    env.regs.wait_commit_idle();
    env.regs.write(REG_CTRL, 2);
    env.regs.write(REG_CTRL, 0);
    env.regs.check_read(table_addr(stream, 0), row[0], '1, "stream table after RX_RESET");
  endtask

  // 2. RESET VALUES AFTER A WHOLE-BLOCK RESET IN TRAFFIC
  task test_reset_values();
    bit [31:0] data;
    bit [31:0] skips;
    bit [63:0] counter;
    bit [127:0] start;
    tb_stream_cfg c;
    tb_rx_state initial_state = new();
    bit [31:0] edges[LAT_EDGES];
    longint unsigned key;

    // every writable register away from its reset value, and state in every unit
    base.setup_traffic(8, 32'h1234);
    env.tx_mon.sinks.delete(0);
    env.rx_recording = 0;
    env.set_port_ipg(20);
    env.regs.write(REG_TOD_SET_SEC, 100);
    env.regs.write(REG_TOD_SET_NS, 5);
    env.regs.write(REG_TOD_CMD, TOD_CMD_SET);
    env.regs.write(REG_TOD_STEP_SEC, 3);
    env.regs.write(REG_TOD_STEP_NS, 7);
    env.regs.write(REG_TOD_INC_FRAC, 32'h8F5C_2A00);
    env.regs.write(REG_TOD_SLEW_FRAC, 32'h0010_0000);
    env.regs.write(REG_TOD_SLEW_CYCLES, 32'h0FFF_FFFF);
    env.regs.write(REG_TOD_CMD, TOD_CMD_SLEW);
    @(negedge vif.clk);
    vif.pps = 1;
    env.wait_cycles(6);
    @(negedge vif.clk);
    vif.pps = 0;
    env.wait_cycles(50);
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      env.regs.write(REG_MIX_LEN + 20'(4 * i), 100 + i);
      env.regs.write(REG_MIX_WEIGHT + 20'(4 * i), 9);
    end
    env.regs.write(REG_ABS_SKIP_SELECT, 1);
    env.regs.write(REG_AN_MAX_LEN, 2000);
    foreach (edges[i]) edges[i] = 32'(1000 + i);
    an_tests.set_edges(edges);
    env.regs.write(REG_CAP_SLICE, 100);
    env.regs.write(REG_CAP_PRE, 3);
    env.regs.write(REG_CAP_POST, 4000);
    env.regs.write(REG_CAP_TRIG_MASK, 32'h3FF);
    env.regs.write(REG_CAP_MATCH_OFFSET, 12);
    for (int i = 0; i < 4; i++) begin
      env.regs.write(REG_CAP_MATCH_DATA + 20'(4 * i), 32'h1111_1111 * (i + 1));
      env.regs.write(REG_CAP_MATCH_MASK + 20'(4 * i), 32'hFF00_0000);
    end
    env.regs.write(REG_CAP_CMD, CAP_CMD_ARM);
    c = base.fixed_gap_cfg(1518, 12, 0, 32'h1234, 0);
    c.word[W_SIG_OFFSET] = 8;
    env.program_stream(0, c);
    c = new();
    start = tb_tod_model::to_units(100, 5, 0);
    c.set_absolute(64, start, ns_units(2000));
    c.set_builder(1, 1, 0, 1, 46, 8, 31'h3);
    env.program_stream(1, c);
    env.regs.commit_streams();
    env.start_stream(0, env.safe_start_key());
    env.regs.stream_cmd(1, STREAM_OP_START);
    env.wait_cycles(3000);

    // the state really left its reset values
    env.regs.write(REG_CMD, CMD_SNAPSHOT);
    env.regs.read64(REG_PORT_COUNTERS + 20'(8 * PC_RX_FRAMES), counter);
    tb_report::check(counter != 0, "no frame received before the reset");
    env.regs.read(REG_CAP_RECORDS, data);
    tb_report::check(data != 0, "no capture record before the reset");
    env.regs.check_read(REG_TOD_STATUS, 3, 32'h3, "SLEW_ACTIVE and PPS_SEEN before the reset");
    env.regs.check_read(REG_STREAM_RUNNING, 3, 32'h3, "STREAM_RUNNING before the reset");
    env.regs.read(REG_ABS_SKIP_COUNT, skips);
    tb_report::check(skips != 0, "no skipped key index before the reset");
    env.regs.read(env.regs.result_addr(0, R_IN_ORDER), data);
    tb_report::check(data != 0, "stream 0 has no result before the reset");
    $display("[reset] before: RX_FRAMES %0d, ABS_SKIP_COUNT %0d", counter, skips);

    // whole-block reset in traffic, then a read raised in cycle 0
    env.whole_reset();
    env.rx_recording = 1;
    env.tx_mon.sinks.push_front(env.tx_sb);
    env.regs.check_read(REG_PORT_IPG, 12, 32'hFF, "PORT_IPG read in cycle 0", 1);

    // every register at its reset value
    env.regs.check_read(REG_ID, 32'h5654_4741, '1, "ID");
    env.regs.check_read(REG_VERSION, 32'h0001_0001, '1, "VERSION");
    env.regs.check_read(REG_CTRL, 0, 32'h3, "CTRL");
    env.regs.check_read(REG_STATUS, 0, 32'h1F, "STATUS");
    env.regs.check_read(REG_START_KEY_LO, 0, '1, "START_KEY_LO");
    env.regs.check_read(REG_START_KEY_HI, 0, 32'hFFFF, "START_KEY_HI");
    env.regs.check_read(REG_TOD_INC_NS, 2, 32'hFF, "TOD_INC_NS");
    env.regs.check_read(REG_TOD_INC_FRAC, 32'h8F5C_28F4, '1, "TOD_INC_FRAC");
    for (bit [19:0] a = REG_TOD_SET_SEC; a <= REG_TOD_SLEW_CYCLES; a += 4)
      env.regs.check_read(a, 0, '1, $sformatf("ToD operand at 0x%03x", a));
    env.regs.check_read(REG_TOD_STATUS, 0, 32'h3, "TOD_STATUS");
    env.regs.check_read(REG_PPS_SEC, 0, '1, "PPS_SEC");
    env.regs.check_read(REG_PPS_NS, 0, '1, "PPS_NS");
    env.regs.check_read(REG_PPS_FRAC, 0, '1, "PPS_FRAC");
    for (int w = 0; w < 8; w++)
      env.regs.check_read(REG_STREAM_RUNNING + 20'(4 * w), 0, '1, "STREAM_RUNNING");
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      env.regs.check_read(REG_MIX_LEN + 20'(4 * i), MIX_RESET_LEN[i], 32'h3FFF, "MIX_LEN");
      env.regs.check_read(REG_MIX_WEIGHT + 20'(4 * i), 1, 32'hFF, "MIX_WEIGHT");
    end
    env.regs.check_read(REG_ABS_SKIP_SELECT, 0, 32'hFF, "ABS_SKIP_SELECT");
    env.regs.check_read(REG_ABS_SKIP_COUNT, 0, '1, "ABS_SKIP_COUNT of stream 0");
    env.regs.write(REG_ABS_SKIP_SELECT, 1);
    env.regs.check_read(REG_ABS_SKIP_COUNT, 0, '1, "ABS_SKIP_COUNT of stream 1");
    env.regs.write(REG_ABS_SKIP_SELECT, 0);
    env.regs.check_read(REG_AN_FIRST_SEQ, 0, '1, "AN_FIRST_SEQ");
    env.regs.check_read(REG_AN_MAX_LEN, 9216, 32'h3FFF, "AN_MAX_LEN");
    env.regs.check_read(REG_AN_SIG_OFFSET, 0, 32'h3F, "AN_SIG_OFFSET");
    for (int i = 0; i < LAT_EDGES; i++)
      env.regs.check_read(REG_AN_LAT_EDGE + 20'(4 * i), 0, '1, "AN_LAT_EDGE");
    for (int i = 0; i <= PH_LAST; i++) begin
      bit [63:0] unused;
      if (i >= PH_TX_SIZE && env.model.an.hist.bin_of_index(i, unused) < 0 && i != PC_TX_CSUM_SKIP)
        continue;
      env.regs.check_read(REG_PORT_COUNTERS + 20'(8 * i), 0, '1, $sformatf("port counter %0d", i));
      env.regs.check_read(REG_PORT_COUNTERS + 20'(8 * i + 4), 0, '1, $sformatf(
                          "port counter %0d high", i));
    end
    env.regs.check_read(REG_CAP_STATUS, 0, '1, "CAP_STATUS");
    env.regs.check_read(REG_CAP_SLICE, 16383, 32'h3FFF, "CAP_SLICE");
    for (bit [19:0] a = REG_CAP_PRE; a <= REG_CAP_MATCH_OFFSET; a += 4)
      env.regs.check_read(a, 0, '1, $sformatf("capture configuration at 0x%03x", a));
    for (bit [19:0] a = REG_CAP_MATCH_DATA; a <= REG_CAP_MATCH_MASK + 20'hC; a += 4)
      env.regs.check_read(a, 0, '1, $sformatf("capture pattern at 0x%03x", a));
    for (bit [19:0] a = REG_CAP_TRIG_POS; a <= REG_CAP_SKIP_BUSY; a += 4)
      env.regs.check_read(a, 0, '1, $sformatf("capture status at 0x%03x", a));
    base.check_schedule_time();
    base.check_tod_reads();

    // per-stream results and bins read the initial state before the first snapshot
    initial_state.state_clear(0);
    env.compare_stream(0, initial_state);
    env.compare_stream(1, initial_state);
    env.compare_stream(1023, initial_state);

    // traffic after the reset runs on the reset values of the active configuration: 3,000-byte
    // frames are not oversize, the port gap is 12, the mix table and the edges are the reset ones
    env.load_templates(base.template_path);
    env.write_templates(64);
    env.channel.sig_offset = 0;
    env.program_stream(0, base.fixed_gap_cfg(3000, 0, 30, 0, 0));
    c = new();
    c.set_rate(10000, 0, 0, 64);
    c.set_lengths(3, 64, 0, 32'h1357_2468);
    c.word[W_REPEAT] = 20;
    c.set_builder(1, 1, 1, 1, 46, 0, 31'h77);
    env.program_stream(1, c);
    env.regs.commit_streams();
    key = env.safe_start_key();
    send('{0, 1}, '{key, key + 301}, '{30, 20});
    env.drain(100000);
    env.print_tx_summary();
    env.check_stream_results(0);
    env.check_stream_results(1);
    env.check_port_counters();

    // a whole-block reset while both path resets are held clears CTRL and STATUS
    env.regs.write(REG_CTRL, 3);
    env.regs.check_read(REG_STATUS, 6, 32'h6, "STATUS with both path resets");
    env.whole_reset();
    env.regs.check_read(REG_CTRL, 0, 32'h3, "CTRL read in cycle 0", 1);
    env.regs.check_read(REG_STATUS, 0, 32'h1F, "STATUS after reset");
    env.regs.write(TEMPLATE_BASE + 20'h100, 32'h5A5A_A5A5);
    env.regs.check_read(TEMPLATE_BASE + 20'h100, 32'h5A5A_A5A5, '1, "template after reset");
    env.regs.check_read(env.regs.result_addr(3, R_FILL), 64, 32'h7F, "A after reset");
    env.regs.check_read(REG_CAP_STATUS, 0, '1, "CAP_STATUS after reset");
    env.regs.stream_cmd(0, STREAM_OP_STOP);
  endtask

  // 3. TIME-OF-DAY COMMAND EDGES
  task test_tod_commands();
    env.loop_on = 0;
    base.setup_traffic();
    base.check_tod_reads();

    // SET and STEP in one write: the SET acts and the STEP is dropped
    env.regs.write(REG_TOD_SET_SEC, 50);
    env.regs.write(REG_TOD_SET_NS, 1000);
    env.regs.write(REG_TOD_STEP_SEC, 3);
    env.regs.write(REG_TOD_STEP_NS, 777);
    base.tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET | TOD_CMD_STEP, 50, 1000);
    env.wait_cycles(20);
    base.check_tod_reads();
    env.wait_cycles(300);
    base.check_tod_reads();
    read_status_bit(STATUS_TOD_WAIT, 0, "TOD_WAIT after SET with STEP");

    // the STEP registers act on their own command
    base.tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, 3, 777);
    env.wait_cycles(20);
    base.check_tod_reads();

    // a second SLEW restarts the count, with the values of its own write
    env.regs.write(REG_TOD_SLEW_FRAC, 32'h0100_0000);
    env.regs.write(REG_TOD_SLEW_CYCLES, 2000);
    base.tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, 64'sh0100_0000, 2000);
    env.wait_cycles(20);
    base.check_tod_reads();
    env.wait_cycles(300);
    env.regs.write(REG_TOD_SLEW_FRAC, -32'sh0200_0000);
    env.regs.write(REG_TOD_SLEW_CYCLES, 500);
    base.tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, -64'sh0200_0000, 500);
    env.regs.write(REG_TOD_SLEW_FRAC, 32'h0FFF_FFFF, RESP_OKAY, 1);
    env.regs.write(REG_TOD_SLEW_CYCLES, 9999, RESP_OKAY, 1);
    env.wait_cycles(20);
    base.check_tod_reads();
    env.regs.check_read(REG_TOD_STATUS, 1, 32'h1, "SLEW_ACTIVE in the second slew");
    env.wait_cycles(600);
    env.regs.check_read(REG_TOD_STATUS, 0, 32'h1, "SLEW_ACTIVE after the second slew");
    base.check_tod_reads();
    env.wait_cycles(1500);
    env.regs.check_read(REG_TOD_STATUS, 0, 32'h1, "SLEW_ACTIVE where the first slew would end");
    base.check_tod_reads();

    // a refused slew value leaves the next SLEW with the accepted one
    env.regs.write(REG_TOD_SLEW_FRAC, 32'h0080_0000);
    env.regs.write(REG_TOD_SLEW_CYCLES, 200);
    env.regs.write(REG_TOD_SLEW_FRAC, 32'h1000_0001, RESP_SLVERR);
    base.tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, 64'sh0080_0000, 200);
    env.wait_cycles(20);
    base.check_tod_reads();
    env.wait_cycles(300);
    base.check_tod_reads();

    // a pulse already high during the reset is not captured, the next rising edge is
    @(negedge vif.clk);
    vif.pps = 1;
    env.whole_reset();
    env.wait_cycles(40);
    @(negedge vif.clk);
    vif.pps = 0;
    env.wait_cycles(10);
    env.regs.check_read(REG_TOD_STATUS, 0, 32'h2, "PPS_SEEN after a pulse held across the reset");
    env.regs.check_read(REG_PPS_SEC, 0, '1, "PPS_SEC after a pulse held across the reset");
    env.regs.check_read(REG_PPS_NS, 0, '1, "PPS_NS after a pulse held across the reset");
    env.regs.check_read(REG_PPS_FRAC, 0, '1, "PPS_FRAC after a pulse held across the reset");
    base.pps_pulse();
    env.regs.check_read(REG_TOD_STATUS, 2, 32'h2, "PPS_SEEN after the next pulse");

    // stamps on the time base after all of it
    begin
      longint unsigned key;
      base.setup_traffic();
      env.program_stream(0, base.fixed_gap_cfg(128, 400, 40, 0, 0));
      env.regs.commit_streams();
      key = env.safe_start_key();
      send('{0}, '{key}, '{40});
      env.drain(50000);
      env.print_tx_summary();
      base.check_tod_reads();
    end
  endtask

  // 4. HOST ACCESSES AROUND A PPS EDGE
  // The access's valid is first sampled k edges after the pulse's first high sample, and the
  // pulse is high for width samples. The bus drives right after a rising edge, as its master
  // expects. Every access must complete and every capture be exact.
  task test_pps_access();
    int widths[4] = '{1, 2, 4, 8};
    bit [31:0] data;
    int trial = 0;
    int ipg = 12;
    env.loop_on = 0;
    base.setup_traffic();
    env.wait_cycles(50);
    foreach (widths[w]) begin
      for (int k = -4; k <= 12; k++) begin
        for (int write = 0; write < 2; write++) begin
          longint unsigned rise;
          bit [31:0] sec;
          bit [31:0] ns;
          bit [31:0] frac;
          $display("[pps] trial %0d: width %0d, access %0s at offset %0d", trial, widths[w],
                   write ? "write" : "read", k);
          fork
            begin
              repeat (4) @(posedge vif.clk);
              @(negedge vif.clk);
              vif.pps = 1;
              rise = vif.cyc + 1;
              repeat (widths[w]) @(posedge vif.clk);
              @(negedge vif.clk);
              vif.pps = 0;
            end
            begin
              repeat (4 + k) @(posedge vif.clk);
              if (write) begin
                ipg = 12 + trial % 7;
                env.regs.write(REG_PORT_IPG, ipg, RESP_OKAY, 1);
              end else env.regs.read(REG_STATUS, data, RESP_OKAY, 1);
            end
          join
          env.wait_cycles(30);
          env.regs.read(REG_PPS_SEC, sec);
          env.regs.read(REG_PPS_NS, ns);
          env.regs.read(REG_PPS_FRAC, frac);
          tb_report::check(tb_tod_model::to_units(sec, ns, frac) == env.tod.at(rise), $sformatf(
                           "[pps] trial %0d: capture %0d.%09d frac 0x%08x, model T(%0d)",
                           trial,
                           sec,
                           ns,
                           frac,
                           rise
                           ));
          env.regs.check_read(REG_PORT_IPG, ipg, 32'hFF, "PORT_IPG after the access");
          env.wait_cycles(20);
          trial++;
        end
      end
    end
    env.regs.check_read(REG_TOD_STATUS, 2, 32'h2, "PPS_SEEN after the pulses");
  endtask

  // 5. AN_FIRST_SEQ IN FORCE AT A STREAM'S FIRST RECORD
  task test_an_first_seq();
    tb_cfg_stream draw = new();
    int length[4];
    bit [31:0] next[4];
    longint unsigned key;
    base.setup_traffic(0, 32'h100);
    env.channel.delay_columns = 300;
    draw.limit_length(64, 600);
    foreach (length[s]) begin
      draw.draw();
      length[s] = draw.length;
    end

    // stream 0 takes its first record under AN_FIRST_SEQ 0x100
    env.program_stream(0, base.fixed_gap_cfg(length[0], 700, 20, 32'h100, 0));
    env.regs.commit_streams();
    key = env.safe_start_key();
    send('{0}, '{key}, '{20});
    env.drain(100000);
    next[0] = 32'h100 + 20;

    // AN_FIRST_SEQ changes without a clear: stream 0 keeps its X, the others take the new one
    commit_first_seq(32'h5000_0000);
    env.take_snapshot();
    for (int s = 0; s < 4; s++) env.compare_stream(s, env.model.an.snap[s]);
    env.program_stream(0, base.fixed_gap_cfg(length[0], 700, 20, next[0], 0));
    env.program_stream(1, base.fixed_gap_cfg(length[1], 700, 20, 32'h5000_0000, 1));
    env.program_stream(2, base.fixed_gap_cfg(length[2], 700, 20, 32'h5000_0005, 2));
    env.regs.commit_streams();
    key = env.safe_start_key();
    send('{0, 1, 2}, '{key, key + 233, key + 517}, '{20, 20, 20});
    env.drain(100000);
    for (int s = 0; s < 4; s++) env.check_stream_results(s);
    tb_report::check(env.model.rx_state[1].lost == 0 && env.model.rx_state[2].lost == 5,
                     "model: streams 1 and 2 did not start from the committed AN_FIRST_SEQ");

    // both clears in one write without a snapshot, then a new AN_FIRST_SEQ before any record
    env.regs.write(REG_CMD, CMD_RX_STATE_CLEAR | CMD_RX_COUNT_CLEAR);
    env.model.rx_state_clear();
    env.model.rx_count_clear();
    commit_first_seq(32'h7000_0000);
    env.channel.reorder_permille = 200;
    env.program_stream(1, base.fixed_gap_cfg(length[1], 700, 40, 32'h7000_0000, 1));
    env.program_stream(3, base.fixed_gap_cfg(length[3], 700, 40, 32'h6FFF_FFF0, 3));
    env.regs.commit_streams();
    key = env.safe_start_key();
    send('{1, 3}, '{key, key + 300}, '{40, 40});
    env.wait_cycles(3000);
    env.channel.reorder_permille = 0;
    env.drain(100000);
    for (int s = 0; s < 4; s++) env.check_stream_results(s);
    env.print_tx_summary();
    env.check_port_counters();
  endtask

  // 6. AN_MAX_LEN AND AN_SIG_OFFSET COMMITTED IN TRAFFIC
  // Each AN_COMMIT is written where both wires have been idle for 8 cycles, so that every
  // record is judged on one side of it. Stream 0 alternates 1,000 and 3,000 bytes with its
  // signature at the end, stream 1 sends 1,500 bytes with its signature 8 bytes before the FCS.
  task test_an_config_commit();
    tb_stream_cfg c;
    longint unsigned key;
    int max_len[2] = '{2000, 1200};
    int sig_offset[2] = '{8, 0};
    env.channel.delay_columns = 200;
    base.setup_traffic();
    c = base.fixed_gap_cfg(1000, 8000, 60, 0, 0);
    c.word[W_GEN_CTRL][5:4] = 1;
    c.word[W_LEN_B] = 3000;
    c.word[W_LEN_STEP] = 2000;
    env.program_stream(0, c);
    c = base.fixed_gap_cfg(1500, 8000, 60, 32'h100, 1);
    c.word[W_SIG_OFFSET] = 8;
    env.program_stream(1, c);
    env.regs.commit_streams();
    key = env.safe_start_key();
    send('{0, 1}, '{key, key + 4700}, '{60, 60});
    for (int round = 0; round < 2; round++) begin
      int quiet = 0;
      while (env.tx_sb.matched < 40 * (round + 1)) env.wait_cycles(10);
      env.regs.write(REG_AN_MAX_LEN, max_len[round]);
      env.regs.write(REG_AN_SIG_OFFSET, sig_offset[round]);
      while (quiet < 8) begin
        env.wait_cycles(1);
        if (env.tx_mon.state == tb_tx_monitor::HUNT && env.channel.out_data.size() == 0 &&
            env.channel.pending.size() == 0)
          quiet++;
        else quiet = 0;
      end
      env.regs.write(REG_CMD, CMD_AN_COMMIT, RESP_OKAY, 1);
      env.model.an.commit();
      env.model.an_max_len = max_len[round];
      env.model.an_sig_offset = sig_offset[round];
      env.channel.sig_offset = sig_offset[round];
      $display("[an] AN_MAX_LEN %0d and AN_SIG_OFFSET %0d committed in cycle %0d after %0d frames",
               max_len[round], sig_offset[round], env.bus.last_write_resp_cycle, env.tx_sb.matched);
    end
    env.drain(200000);
    env.print_tx_summary();
    tb_report::check(
        env.model.counter[PC_RX_OVERSIZE] != 0 && env.model.counter[PC_RX_SIG_ERR] != 0,
        "model: the commits changed no verdict");
    env.regs.check_read(REG_AN_MAX_LEN, 1200, 32'h3FFF, "AN_MAX_LEN after the commits");
    env.regs.check_read(REG_AN_SIG_OFFSET, 0, 32'h3F, "AN_SIG_OFFSET after the commits");
    env.check_stream_results(0);
    env.check_stream_results(1);
    env.check_port_counters();
    an_tests.check_port_hist(env.model.an.snap_hist, env.model.an.snap_hist, "after the commits");
  endtask

  // 7. SEQUENCE AND LATENCY EDGES
  // One stream, renumbered to receive stream 1023, across the 32-bit sequence wrap
  task test_seq_edges();
    tb_edit_channel channel = new();
    tb_cfg_stream draw = new();
    bit [31:0] edges[LAT_EDGES];
    longint unsigned key;
    tb_rx_state st;
    int frames = 300;
    channel.delay_columns = 300;
    env.channel = channel;
    env.tx_mon.sinks[1] = channel;
    base.setup_traffic(0, 32'hFFFF_FF00);
    env.regs.write(REG_TOD_SET_SEC, 20);
    env.regs.write(REG_TOD_SET_NS, 0);
    base.tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 20, 0);
    base.settle_tod();
    foreach (edges[i]) edges[i] = 32'(150 + 10 * i);
    edges[LAT_EDGES-1] = 32'd4_000_000_000;
    an_tests.set_edges(edges);
    channel.stream_number = 1023;

    // reordered within the window, a duplicate, a loss of 70, frames back at i = 60, 63 and 64
    channel.plan_hold(10, 12);
    channel.plan_copy(20, 30);
    for (int j = 40; j < 110; j++) channel.plan_drop(j);
    channel.plan_hold(45, 115);
    channel.plan_hold(130, 190);
    channel.plan_hold(140, 203);
    channel.plan_hold(150, 214);
    channel.plan_copy(160, 223);
    channel.plan_copy(170, 234);

    // latencies of about 4.2 s (valid) and 4.3 s, a transmit second with 999,999,999 ns and 10^9 ns
    channel.plan_stamp(250, tb_edit_channel::EDIT_STAMP_BACK, 64'd4_200_000_000);
    channel.plan_stamp(251, tb_edit_channel::EDIT_STAMP_BACK, 64'd4_300_000_000);
    channel.plan_stamp(252, tb_edit_channel::EDIT_LAST_NS);
    channel.plan_stamp(253, tb_edit_channel::EDIT_OVER_NS);
    channel.plan_stamp(260, tb_edit_channel::EDIT_STAMP_BACK, 64'd4_200_000_000);

    draw.limit_length(64, 200);
    draw.draw();
    env.program_stream(0, base.fixed_gap_cfg(draw.length, 500, frames, 32'hFFFF_FF00, 0));
    env.regs.commit_streams();
    key = env.safe_start_key();
    send('{0}, '{key}, '{frames});
    env.drain(200000);
    env.print_tx_summary();
    st = env.model.rx_state[1023];
    $display(
        "[seq] model: in order %0d, lost %0d, reordered %0d, duplicate %0d, late %0d, range %0d",
        st.in_order, st.lost, st.reordered, st.duplicate, st.late, st.range_err);
    tb_report::check(st.reordered == 3 && st.duplicate == 2 && st.late == 3 && st.range_err == 2,
                     "model: the planned edits did not give their classes");
    tb_report::check(st.lat_max > 40'(64'd4_000_000_000 * 256), "model: no latency above 4 s");
    env.check_stream_results(1023);
    env.check_stream_results(0);
    env.check_port_counters();
  endtask

  // 8. REPEAT COUNTS, STOPS AND RESTARTS IN EVERY MODE
  task test_repeat_edges();
    tb_seq_checker follower;
    tb_cfg_stream draw = new();
    tb_stream_cfg c[8];
    tb_stream_cfg raised[4];
    bit [31:0] running;
    int stopped_frames[8];
    int restart_at;
    bit finished;
    env.loop_on = 0;
    base.setup_traffic();
    follower = new(env.model);
    env.tx_mon.sinks.delete();
    env.tx_mon.sinks.push_back(follower);
    draw.limit_length(64, 300);
    draw.limit_gap(200, 800);
    draw.limit_period(2500, 3500, 50);

    // 0 fixed gap, 1 rate, 2 bursts of 4, 3 absolute time, 4 and 6 run until stopped, 5 sends
    // one frame, 7 sends bursts of 3 and is stopped and restarted
    for (int s = 0; s < 8; s++) begin
      draw.draw();
      c[s] = base.fixed_gap_cfg(draw.length, draw.gap, 0, draw.first_seq, s % 4);
    end
    c[0].word[W_REPEAT] = 10;
    c[1].set_rate(2 * draw.period, draw.remainder, 50, c[1].len_a());
    c[1].word[W_REPEAT] = 75;
    c[2].set_burst(c[2].len_a(), draw.gap, 4, 20000);
    c[2].word[W_REPEAT] = 20;
    c[3].set_absolute(c[3].len_a(), base.tod_now() + ns_units(20_000), ns_units(1000));
    c[3].word[W_REPEAT] = 20;
    c[4].word[W_GAP] = 40000;
    c[5].word[W_REPEAT] = 1;
    c[6].set_absolute(c[6].len_a(), base.tod_now() + ns_units(22_000), ns_units(3000));
    c[7].set_burst(c[7].len_a(), draw.gap, 3, 30000);
    c[7].word[W_REPEAT] = 6;
    for (int s = 0; s < 8; s++) begin
      env.program_stream(s, c[s]);
      follower.expect_stream(s, c[s].word[W_FIRST_SEQ], c[s]);
    end
    env.regs.commit_streams();
    for (int s = 0; s < 8; s++) begin
      if (s == 3 || s == 6) env.regs.stream_cmd(s, STREAM_OP_START);
      else env.start_stream(s, env.safe_start_key(64 * s));
    end

    // OP 0 and 3 leave a running stream alone, and a stop of an idle stream does nothing
    while (follower.frames[4] < 1) env.wait_cycles(1);
    env.regs.stream_cmd(4, 0);
    env.regs.stream_cmd(4, 3);
    env.regs.stream_cmd(4, 3, 1);
    while (follower.frames[5] < 1 || follower.frames[0] < 10) env.wait_cycles(10);
    env.wait_cycles(300);
    env.regs.stream_cmd(5, STREAM_OP_STOP);
    env.regs.read(REG_STREAM_RUNNING, running);
    tb_report::check(running[0] == 0 && running[5] == 0 && running[4] == 1, $sformatf(
                     "STREAM_RUNNING 0x%08x after the repeat counts of 0 and 5", running));

    // stops of burst stream 7 inside its bursts and of absolute-time stream 6
    while (follower.frames[7] < 5) env.wait_cycles(1);
    env.regs.stream_cmd(7, STREAM_OP_STOP);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h80, "STREAM_RUNNING after the stop of stream 7");
    while (follower.frames[6] < 3) env.wait_cycles(1);
    env.regs.stream_cmd(6, STREAM_OP_STOP);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h40, "STREAM_RUNNING after the stop of stream 6");
    env.wait_cycles(2000);
    stopped_frames[6] = follower.frames[6];
    stopped_frames[7] = follower.frames[7];

    // a commit raises REPEAT: idle stream 0 stays idle, the running ones go on to the new count
    while (follower.frames[3] < 3) env.wait_cycles(10);
    tb_report::check(follower.frames[1] < 75 && follower.frames[2] < 80 && follower.frames[3] < 20,
                     "setup: a stream reached its repeat count before the commit");
    raised[0] = c[0].copy();
    raised[0].word[W_REPEAT] = 25;
    for (int s = 1; s < 4; s++) begin
      raised[s] = c[s].copy();
      raised[s].word[W_LEN_A] = c[s].len_a() + 8;
      raised[s].word[W_LEN_B] = c[s].len_a() + 8;
    end
    raised[1].word[W_REPEAT] = 95;
    raised[2].word[W_REPEAT] = 24;
    raised[3].word[W_REPEAT] = 30;
    for (int s = 0; s < 4; s++) env.program_stream(s, raised[s]);
    for (int s = 1; s < 4; s++) follower.new_config(s, raised[s]);
    env.regs.commit_streams();
    env.wait_cycles(3000);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h1,
                        "STREAM_RUNNING of stream 0 after the commit");
    tb_report::check(follower.frames[0] == 10, $sformatf(
                     "stream 0 sent %0d frames after a commit raised REPEAT of the idle stream",
                     follower.frames[0]
                     ));

    // restarts: stream 0 with its new count, stream 7 from its first frame, stream 4 while running
    follower.expect_stream(0, raised[0].word[W_FIRST_SEQ], raised[0]);
    env.start_stream(0, env.safe_start_key());
    follower.expect_stream(7, c[7].word[W_FIRST_SEQ], c[7]);
    env.start_stream(7, env.safe_start_key(100));
    restart_at = follower.frames[4] + 1;
    while (follower.frames[4] < restart_at) env.wait_cycles(1);
    follower.expect_stream(4, c[4].word[W_FIRST_SEQ], c[4]);
    env.start_stream(4, env.safe_start_key());
    restart_at = follower.frames[4];

    // every stream to its count
    finished   = 0;
    for (int waited = 0; waited < 100000 && !finished; waited += 100) begin
      finished = follower.frames[0] >= 35 && follower.frames[1] >= 95 &&
          follower.frames[2] >= 96 && follower.frames[3] >= 30 &&
          follower.frames[7] >= stopped_frames[7] + 18;
      env.wait_cycles(100);
    end
    tb_report::check(follower.frames[4] >= restart_at + 2,
                     "stream 4 sent nothing after its restart");
    env.regs.stream_cmd(4, STREAM_OP_STOP);
    env.wait_cycles(4000);
    env.regs.read(REG_STREAM_RUNNING, running);
    tb_report::check(running[7:0] == 0, $sformatf("STREAM_RUNNING 0x%08x at the end", running));
    follower.report();
    tb_report::check(
        follower.frames[0] == 35, $sformatf(
        "stream 0: %0d frames, expected 10 and 25 after the restart", follower.frames[0]));
    tb_report::check(follower.frames[1] == 95, $sformatf(
                     "stream 1: %0d frames, expected 95", follower.frames[1]));
    tb_report::check(follower.frames[2] == 96, $sformatf(
                     "stream 2: %0d frames, expected 24 bursts of 4", follower.frames[2]));
    tb_report::check(follower.frames[3] == 30, $sformatf(
                     "stream 3: %0d frames, expected 30", follower.frames[3]));
    tb_report::check(follower.frames[5] == 1, $sformatf(
                     "stream 5: %0d frames, expected 1", follower.frames[5]));
    tb_report::check(
        follower.frames[6] == stopped_frames[6], $sformatf(
        "stream 6: %0d frames, %0d when it was stopped", follower.frames[6], stopped_frames[6]));
    tb_report::check(follower.frames[7] == stopped_frames[7] + 18, $sformatf(
                     "stream 7: %0d frames, %0d before the stop and 18 after the restart",
                     follower.frames[7],
                     stopped_frames[7]
                     ));
    tb_report::check(follower.unmatched == 0, "frames that follow no stream");
  endtask

  // 9. PAYLOAD KINDS, LENGTH LIMITS, TEMPLATE WRAP AND SIGNATURE FIT
  task test_payload_lengths();
    tb_stream_cfg c[8];
    int streams[$];
    longint unsigned keys[$];
    int counts[$] = '{15, 15, 20, 12, 10, 10, 14, 9};
    int gaps[8] = '{6000, 20000, 3000, 20000, 6000, 30000, 1500, 1500};
    longint unsigned base_key;
    env.channel.delay_columns = 200;
    base.setup_traffic();
    env.write_templates(128);

    // the last 256 bytes of the template memory, read by templates that wrap at 128 KiB
    for (int i = TEMPLATE_BYTES / 4 - 64; i < TEMPLATE_BYTES / 4; i++) begin
      bit [31:0] word = $urandom;
      env.regs.write(TEMPLATE_BASE + 20'(4 * i), word);
      for (int b = 0; b < 4; b++) env.model.template_mem[4*i+b] = word[8*b+:8];
    end

    for (int s = 0; s < 8; s++)
      c[s] = base.fixed_gap_cfg(300, gaps[s], counts[s], 32'(1000 * s), 0);
    c[0].word[W_BLD_CTRL][3:2] = 2;  // acts as incrementing
    c[1].word[W_LEN_A] = 1000;
    c[1].word[W_LEN_B] = 1000;
    c[1].word[W_BLD_CTRL][3:2] = 3;
    c[2].word[W_GEN_CTRL][5:4] = 1;  // stepped from 8: 64, 64, 64, 80, ...
    c[2].word[W_LEN_A] = 8;
    c[2].word[W_LEN_B] = 200;
    c[2].word[W_LEN_STEP] = 24;
    c[3].word[W_GEN_CTRL][5:4] = 1;  // stepped to 12,000: limited to 9,216
    c[3].word[W_LEN_A] = 9000;
    c[3].word[W_LEN_B] = 12000;
    c[3].word[W_LEN_STEP] = 300;
    c[4].word[W_TPL_BASE] = 2047;
    c[4].word[W_TPL_LEN] = 120;
    c[5].word[W_LEN_A] = 1500;
    c[5].word[W_LEN_B] = 1500;
    c[5].word[W_TPL_BASE] = 2044;
    c[5].word[W_TPL_LEN] = 700;
    c[5].word[W_BLD_CTRL][3:2] = 1;  // PRBS from the all-ones state
    c[5].word[W_PRBS_SEED] = 0;
    c[6].word[W_GEN_CTRL][5:4] = 1;  // signature 45 bytes before the end fits from 69 bytes on
    c[6].word[W_LEN_A] = 64;
    c[6].word[W_LEN_B] = 70;
    c[6].word[W_LEN_STEP] = 1;
    c[6].word[W_SIG_OFFSET] = 45;
    c[7].word[W_GEN_CTRL][5:4] = 1;  // signature at byte 41 fits from 65 bytes on
    c[7].word[W_LEN_A] = 64;
    c[7].word[W_LEN_B] = 66;
    c[7].word[W_LEN_STEP] = 1;
    c[7].word[W_BLD_CTRL][1] = 0;
    c[7].word[W_SIG_OFFSET] = 41;
    for (int s = 0; s < 8; s++) env.program_stream(s, c[s]);
    env.regs.commit_streams();
    base_key = env.safe_start_key(500);
    for (int s = 0; s < 8; s++) begin
      streams.push_back(s);
      keys.push_back(base_key + longint'(613 * s));
    end
    send(streams, keys, counts);
    env.drain(200000);
    env.print_tx_summary();
    tb_report::check(
        env.model.counter[PC_TX_SIG_NOFIT] == 13, $sformatf(
        "model: %0d signatures that do not fit, expected 13", env.model.counter[PC_TX_SIG_NOFIT]));
    for (int s = 0; s < 6; s++) env.check_stream_results(s, 0);
    env.check_port_counters();
  endtask
endclass
