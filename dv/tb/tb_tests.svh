// Top-level tests, selected by +TEST=name.
class tb_tests;
  tb_env env;
  virtual tb_if vif;
  string template_path;
  bit [19:0] unmapped_addrs[] = '{
      20'h0002C,
      20'h003FC,
      20'h00FFC,
      20'h0100C,
      20'h01FFC,
      20'h02000,
      20'h07FFC,
      20'h18000,
      20'h1FFFC,
      20'h90000,
      20'hFFFFC
  };
  bit [19:0] read_only_addrs[] = '{
      REG_ID,
      REG_VERSION,
      REG_STATUS,
      REG_STIME_LO,
      REG_STIME_HI,
      REG_TOD_SEC,
      REG_TOD_NS,
      REG_TOD_FRAC,
      REG_TOD_STATUS,
      REG_PPS_SEC,
      REG_STREAM_RUNNING,
      REG_PORT_COUNTERS,
      RESULTS_BASE,
      RESULTS_BASE + 20'h7C
  };

  function new(virtual tb_if vif);
    this.vif = vif;
    env = new(vif);
    if (!$value$plusargs("TEMPLATES=%s", template_path))
      template_path = "dv/tests/cases/templates.hex";
  endfunction

  task run(string name);
    fork
      env.run();
    join_none
    env.bus.idle_bus();
    env.whole_reset();
    case (name)
      "reg_smoke": test_reg_smoke();
      "reg_phase": test_reg_phase();
      "line_rate": test_line_rate();
      "launch": test_launch();
      "loopback": test_loopback();
      "latency": test_latency();
      "dr1_gap_per_stream": test_dr1();
      "dr6_release_order": test_dr6();
      "dr_commit": test_dr_commit();
      "dr_state_clear": test_dr_state_clear();
      "dr_tod_step": test_dr_tod_step();
      "reset_tx": test_reset_tx();
      "reset_rx": test_reset_rx();
      "reset_whole": test_reset_whole();
      "all_streams": test_all_streams();
      "rx_errors": test_rx_errors();
      "rx_clear": test_rx_clear();
      "tod": test_tod();
      "stream_ctrl": test_stream_ctrl();
      "fbld_streams": test_fbld_streams();
      "fbld_modes": test_fbld_modes();
      "fbld_commit": test_fbld_commit();
      "cap_regs", "cap_classes", "cap_match", "cap_depth", "cap_wrap", "cap_slice",
          "cap_line_rate", "cap_reset_rx", "cap_burst", "cap_runt_second", "cap_runt_burst": begin
        tb_cap_tests cap_tests = new(env, vif, template_path);
        cap_tests.run(name);
      end
      "sched_burst": test_sched_burst();
      "sched_lengths": test_sched_lengths();
      "sched_abs": test_sched_abs();
      "sched_timed_start": test_sched_timed_start();
      "sched_timed_slew": test_sched_timed_slew();
      "sched_commit_edges": test_sched_commit_edges();
      "sched_abs_step": test_sched_abs_step();
      "sched_commit_launch": test_sched_commit_launch();
      "sched_abs_accuracy": test_sched_abs_accuracy();
      "sched_mixed": test_sched_mixed();
      "mix_traffic", "mix_commit_launch": begin
        tb_tests_mix mix_tests = new(this);
        mix_tests.run(name);
      end
      "sched_abs_long_period": test_sched_abs_long_period();
      "sched_abs_set": test_sched_abs_set();
      "sched_abs_commit": test_sched_abs_commit();
      "sched_timed_tod": test_sched_timed_tod();
      "sched_abs_tod_wait": test_sched_abs_tod_wait();
      "sched_abs_order": test_sched_abs_order();
      "sched_cmd_order": test_sched_cmd_order();
      "sched_cmd_order_reset": test_sched_cmd_order_reset();
      "sched_abs_start_step": test_sched_abs_start_step();
      "sched_release_rate": test_sched_release_rate();
      "line_rate_mix": test_line_rate_mix();
      "sched_cmd_race": test_sched_cmd_race();
      "sched_abs_step_all": test_sched_abs_step_all();
      "sched_abs_set_all": test_sched_abs_set_all();
      "sched_abs_start_past": test_sched_abs_start_past();
      "sched_abs_commit_all": test_sched_abs_commit_all();
      "sched_abs_skip_sat": test_sched_abs_skip_sat();
      "sched_tod_wrap": test_sched_tod_wrap();
      "sched_tod_overbooked": test_sched_tod_overbooked();
      "sched_timed_near_step": test_sched_timed_near_step();
      "sched_reload_other": test_sched_reload_other();
      "sched_cmd_bank_race": test_sched_cmd_bank_race();
      "line_rate_pick": test_line_rate_pick();
      "sched_all_start_race": test_sched_all_start_race();
      "sched_reset_start_race": test_sched_reset_start_race();
      default: begin
        tb_tests_an analyzer_tests = new(this);
        tb_tests_rx rx_tests = new(this);
        tb_tests_release release_tests = new(this);
        tb_tests_l4 transport_tests = new(this);
        tb_tests_visit visit_tests = new(this);
        tb_tests_hold hold_tests = new(this);
        bit known;
        analyzer_tests.run(name, known);
        if (!known) rx_tests.run(name, known);
        if (!known) release_tests.run(name, known);
        if (!known) transport_tests.run(name, known);
        if (!known) visit_tests.run(name, known);
        if (!known) hold_tests.run(name, known);
        if (!known) tb_report::error($sformatf("unknown test %s", name));
      end
    endcase
    tb_report::final_result(name);
  endtask

  `include "tb_tests_sched.svh"
  `include "tb_tests_abs.svh"
  `include "tb_tests_sched2.svh"
  `include "tb_tests_sched3.svh"
  `include "tb_tests_order.svh"

  // COMMON SETUP
  task setup_traffic(int sig_offset = 0, bit [31:0] first_seq = 0);
    env.load_templates(template_path);
    env.write_templates(64);
    env.analyzer_config(first_seq, 9216, sig_offset);
  endtask

  function tb_stream_cfg fixed_gap_cfg(int length, int gap, int repeat_count,
                                       bit [31:0] first_seq = 0, int tpl_slot = 0);
    tb_stream_cfg c = new();
    c.set_fixed_gap(length, gap);
    c.word[W_REPEAT] = repeat_count;
    c.word[W_FIRST_SEQ] = first_seq;
    c.set_builder(1, 1, 0, tpl_slot, 42, 0, 31'h0);
    return c;
  endfunction

  // Plans every started stream and hands the merged order to the scoreboard
  function void expect_streams(int streams[$], longint unsigned keys[$], int counts[$]);
    tb_tx_desc plan[$];
    foreach (streams[i]) env.model.plan_stream(streams[i], keys[i], counts[i], plan);
    tb_model::sort_plan(plan);
    foreach (plan[i]) env.tx_sb.expected.push_back(plan[i]);
  endfunction

  // 1. REGISTERS
  task test_reg_smoke();
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [31:0] refused_inc_ns[3] = '{0, 1, 3};

    // first cycle after the whole-block reset
    fork
      env.regs.read(REG_ID, data, RESP_OKAY, 1);
      env.regs.write(REG_PORT_IPG, 16, RESP_OKAY, 1);
    join
    tb_report::check(data == 32'h56544741, $sformatf("ID reads 0x%08x in cycle 1", data));
    env.regs.check_read(REG_PORT_IPG, 16, 32'hFF, "PORT_IPG after a write in cycle 1");
    env.whole_reset();

    // identification and reset values
    env.regs.check_read(REG_ID, 32'h56544741, '1, "ID");
    env.regs.check_read(REG_VERSION, 32'h00010001, '1, "VERSION");
    env.regs.check_read(REG_CTRL, 0, 32'h3, "CTRL");
    env.regs.check_read(REG_STATUS, 0, 32'hF, "STATUS");
    env.regs.check_read(REG_START_KEY_LO, 0, '1, "START_KEY_LO");
    env.regs.check_read(REG_START_KEY_HI, 0, 32'hFFFF, "START_KEY_HI");
    env.regs.check_read(REG_PORT_IPG, 12, 32'hFF, "PORT_IPG");
    env.regs.check_read(REG_TOD_INC_NS, 2, 32'hFF, "TOD_INC_NS");
    env.regs.check_read(REG_TOD_INC_FRAC, 32'h8F5C28F4, '1, "TOD_INC_FRAC");
    for (bit [19:0] a = REG_TOD_SET_SEC; a <= REG_TOD_SLEW_CYCLES; a += 4)
      env.regs.check_read(a, 0, '1, "ToD command operand");
    env.regs.check_read(REG_TOD_STATUS, 0, 32'h3, "TOD_STATUS");
    env.regs.check_read(REG_PPS_SEC, 0, '1, "PPS_SEC");
    env.regs.check_read(REG_PPS_NS, 0, '1, "PPS_NS");
    env.regs.check_read(REG_PPS_FRAC, 0, '1, "PPS_FRAC");
    for (int w = 0; w < 8; w++)
      env.regs.check_read(REG_STREAM_RUNNING + 20'(4 * w), 0, '1, "STREAM_RUNNING");
    env.regs.check_read(REG_AN_FIRST_SEQ, 0, '1, "AN_FIRST_SEQ");
    env.regs.check_read(REG_AN_MAX_LEN, 9216, 32'h3FFF, "AN_MAX_LEN");
    env.regs.check_read(REG_AN_SIG_OFFSET, 0, 32'h3F, "AN_SIG_OFFSET");

    // write-only locations read 0 with OKAY
    env.regs.check_read(REG_CMD, 0, '1, "CMD");
    env.regs.check_read(REG_STREAM_CMD, 0, '1, "STREAM_CMD");
    env.regs.check_read(REG_TOD_CMD, 0, '1, "TOD_CMD");

    // SLVERR cases change nothing
    env.regs.read(REG_ID + 1, data, RESP_SLVERR);
    env.regs.read(REG_VERSION + 2, data, RESP_SLVERR);
    env.regs.write(REG_PORT_IPG + 1, 20, RESP_SLVERR);
    env.bus.write(REG_PORT_IPG, 30, 4'h1, resp);
    tb_report::check(resp == RESP_SLVERR, "partial strobe write did not get SLVERR");
    env.bus.write(REG_PORT_IPG, 30, 4'h7, resp);
    tb_report::check(resp == RESP_SLVERR, "partial strobe write did not get SLVERR");
    env.regs.check_read(REG_PORT_IPG, 12, 32'hFF, "PORT_IPG after refused writes");
    foreach (unmapped_addrs[i]) begin
      env.regs.read(unmapped_addrs[i], data, RESP_SLVERR);
      env.regs.write(unmapped_addrs[i], 32'hDEAD_BEEF, RESP_SLVERR);
    end
    foreach (read_only_addrs[i]) env.regs.write(read_only_addrs[i], 32'h1234_5678, RESP_SLVERR);
    env.regs.check_read(REG_ID, 32'h56544741, '1, "ID after a refused write");
    env.regs.check_read(REG_CTRL, 0, 32'h3, "CTRL after refused writes");

    // a read that meets a write: performed after it when accepted with or after its last half
    for (int trial = 0; trial < 6; trial++) begin
      bit [31:0] before_value = 32'(20 + trial);
      bit [31:0] after_value = 32'(40 + trial);
      longint unsigned last_half;
      env.regs.write(REG_PORT_IPG, before_value);
      fork
        env.regs.write(REG_PORT_IPG, after_value, RESP_OKAY, trial < 3);
        env.regs.read(REG_PORT_IPG, data, RESP_OKAY, trial < 3);
      join
      last_half = (env.bus.last_write_addr_cycle > env.bus.last_write_data_cycle) ?
          env.bus.last_write_addr_cycle : env.bus.last_write_data_cycle;
      if (env.bus.last_read_addr_cycle >= last_half)
        tb_report::check(data[7:0] == after_value[7:0], $sformatf(
                         "read accepted in cycle %0d, write complete in cycle %0d, read 0x%0h",
                         env.bus.last_read_addr_cycle,
                         last_half,
                         data
                         ));
      else
        tb_report::check(data[7:0] == before_value[7:0] || data[7:0] == after_value[7:0], $sformatf(
                         "read of PORT_IPG during a write returned 0x%0h", data));
    end
    env.regs.write(REG_PORT_IPG, 12);

    // read back
    env.regs.write(REG_PORT_IPG, 8'd20);
    env.regs.check_read(REG_PORT_IPG, 20, 32'hFF, "PORT_IPG");
    env.regs.write(REG_START_KEY_LO, 32'hA5A5_0001);
    env.regs.write(REG_START_KEY_HI, 32'h0000_BEEF);
    env.regs.check_read(REG_START_KEY_LO, 32'hA5A5_0001, '1, "START_KEY_LO");
    env.regs.check_read(REG_START_KEY_HI, 32'hBEEF, 32'hFFFF, "START_KEY_HI");
    begin
      bit [31:0] values[32];
      foreach (values[w]) values[w] = $urandom;
      values[W_GEN_CTRL] = {
        23'd0, values[W_GEN_CTRL][8], 2'd0, values[W_GEN_CTRL][5:4], 2'd0, 2'd0
      };
      for (int w = 1; w <= 3; w++) values[w] &= 32'h3FFF;
      values[W_GAP] &= 32'hFF_FFFF;
      values[W_PERIOD_HI] &= 32'hFFFF;
      values[W_BLD_CTRL] &= 32'h13;
      values[W_TPL_BASE] &= 32'h7FF;
      values[W_TPL_LEN] &= 32'h3FFF;
      values[W_SIG_OFFSET] &= 32'h3FFF;
      values[W_PRBS_SEED] &= 32'h7FFF_FFFF;
      for (int w = 0; w < 32; w++)
      env.regs.write(STREAM_TABLE_BASE + 20'(5 * STREAM_STRIDE + 4 * w), values[w]);
      for (int w = 0; w < 32; w++)
      env.regs.check_read(STREAM_TABLE_BASE + 20'(5 * STREAM_STRIDE + 4 * w), values[w], '1,
                          $sformatf("stream 5 word %0d", w));
    end
    for (int i = 0; i < 8; i++)
      env.regs.write(TEMPLATE_BASE + 20'(4 * (1000 + i)), 32'h0101_0101 * i);
    for (int i = 0; i < 8; i++)
      env.regs.check_read(TEMPLATE_BASE + 20'(4 * (1000 + i)), 32'h0101_0101 * i, '1,
                          "template word");

    // result window after reset: state cleared
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_EXPECTED), 0, '1, "EXPECTED");
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_WINDOW), '1, '1, "WINDOW low");
    env.regs.check_read(RESULTS_BASE + 20'(4 * (R_WINDOW + 1)), '1, '1, "WINDOW high");
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_FILL), 64, 32'h7F, "A");
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_LAT_MIN), '1, '1, "LAT_MIN low");
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_LAT_MAX), 0, '1, "LAT_MAX low");

    // A stream without a record since the clear reads the AN_FIRST_SEQ in force
    env.regs.write(REG_AN_FIRST_SEQ, 32'h100);
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_EXPECTED), 0, '1, "EXPECTED before AN_COMMIT");
    env.regs.write(REG_CMD, CMD_AN_COMMIT);
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_EXPECTED), 32'h100, '1,
                        "EXPECTED after AN_COMMIT");
    env.regs.write(REG_CMD, CMD_RX_STATE_CLEAR);
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_EXPECTED), 32'h100, '1,
                        "EXPECTED after RX_STATE_CLEAR");
    env.regs.check_read(RESULTS_BASE + 20'(4 * (R_EXPECTED + 513 * 32)), 32'h100, '1,
                        "EXPECTED of stream 513 after RX_STATE_CLEAR");

    // time views move
    check_schedule_time();
    check_tod_reads();

    // transmit path reset
    env.regs.write(REG_CTRL, 1);
    env.regs.check_read(REG_STATUS, 2, 32'h6, "STATUS with TX_RESET");
    env.regs.read(TEMPLATE_BASE, data, RESP_SLVERR);
    env.regs.write(TEMPLATE_BASE, 32'h55, RESP_SLVERR);
    env.regs.stream_cmd(0, STREAM_OP_STOP, 0, RESP_SLVERR);
    env.regs.check_read(REG_PORT_IPG, 20, 32'hFF, "PORT_IPG while TX_RESET");
    env.regs.check_read(RESULTS_BASE, 32'h100, '1, "results while TX_RESET");
    env.regs.write(REG_CTRL, 0);
    env.regs.check_read(TEMPLATE_BASE + 20'(4 * 1001), 32'h0101_0101, '1,
                        "template right after TX_RESET", 1);
    env.regs.check_read(REG_STATUS, 0, 32'h6, "STATUS after TX_RESET");

    // receive path reset
    env.regs.write(REG_CTRL, 2);
    env.regs.check_read(REG_STATUS, 4, 32'h6, "STATUS with RX_RESET");
    env.regs.read(RESULTS_BASE, data, RESP_SLVERR);
    env.regs.check_read(TEMPLATE_BASE + 20'(4 * 1002), 32'h0202_0202, '1,
                        "template while RX_RESET");
    env.regs.write(REG_CTRL, 0);
    env.regs.check_read(RESULTS_BASE + 20'(4 * R_FILL), 64, 32'h7F, "A right after RX_RESET", 1);
    env.regs.check_read(REG_STATUS, 0, 32'h6, "STATUS after RX_RESET");
    env.regs.check_read(REG_CTRL, 0, 32'h3, "CTRL");

    // snapshot of the counters after reset
    for (int i = 0; i < 2 * PC_COUNT; i++)
      env.regs.check_read(REG_PORT_COUNTERS + 20'(4 * i), 0, '1, "counter");

    // TOD_INC_NS takes only 2, so the increment stays within 2 to 3 ns
    foreach (refused_inc_ns[i]) env.regs.write(REG_TOD_INC_NS, refused_inc_ns[i], RESP_SLVERR);
    env.regs.check_read(REG_TOD_INC_NS, 2, 32'hFF, "TOD_INC_NS after refused values");
    env.regs.check_read(REG_TOD_INC_FRAC, 32'h8F5C28F4, '1, "TOD_INC_FRAC after refused values");
    env.regs.write(REG_TOD_INC_NS, 2);
    env.regs.check_read(REG_TOD_INC_NS, 2, 32'hFF, "TOD_INC_NS written with 2");
    check_tod_reads();
  endtask

  // Accesses raised at points all over the cycle, each seen exactly once by the port
  task test_reg_phase();
    realtime rise;
    realtime half;
    string phase_names[6] = '{
        "at a rising edge",
        "at a falling edge",
        "a quarter cycle after a falling edge",
        "a quarter cycle after a rising edge",
        "at the time of a falling edge, reached by a delay",
        "at the time of a rising edge, reached by a delay"
    };
    @(posedge vif.clk);
    rise = $realtime;
    @(negedge vif.clk);
    half = $realtime - rise;

    // first without delays or stalls, then with both
    for (int round = 0; round < 2; round++) begin
      env.bus.random_timing = round;
      foreach (phase_names[phase]) begin
        bit [31:0] value = {8'h5A, 8'(round), 16'(phase)};
        bit [31:0] data;
        int unsigned start_counts[5];
        string where = $sformatf("round %0d, raised %s", round, phase_names[phase]);

        count_handshakes(start_counts);
        start_at_phase(phase, half);
        env.regs.write(REG_START_KEY_LO, value);
        check_handshakes(start_counts, '{1, 1, 1, 0, 0}, {"write ", where});

        count_handshakes(start_counts);
        start_at_phase(phase, half);
        env.regs.read(REG_START_KEY_LO, data);
        tb_report::check(data == value, $sformatf(
                         "%s: START_KEY_LO reads 0x%08x, expected 0x%08x", where, data, value));
        check_handshakes(start_counts, '{0, 0, 0, 1, 1}, {"read ", where});

        count_handshakes(start_counts);
        start_at_phase(phase, half);
        fork
          env.regs.write(REG_START_KEY_LO, ~value);
          env.regs.read(REG_ID, data);
        join
        tb_report::check(data == 32'h56544741, $sformatf("%s: ID reads 0x%08x", where, data));
        check_handshakes(start_counts, '{1, 1, 1, 1, 1}, {"write and read ", where});
        env.regs.check_read(REG_START_KEY_LO, ~value, '1, {"START_KEY_LO ", where});
      end
    end
    env.bus.random_timing = 1;
  endtask

  task start_at_phase(int phase, realtime half);
    case (phase)
      0: @(posedge vif.clk);
      1: @(negedge vif.clk);
      2: begin
        @(negedge vif.clk);
        #(half / 2);
      end
      3: begin
        @(posedge vif.clk);
        #(half / 2);
      end
      4: begin
        @(posedge vif.clk);
        #(half);
      end
      default: begin
        @(negedge vif.clk);
        #(half);
      end
    endcase
  endtask

  // Waits for a falling edge, by which the counts hold every handshake of the last rising edge
  task count_handshakes(output int unsigned counts[5]);
    @(negedge vif.clk);
    counts = '{
        vif.aw_handshakes,
        vif.w_handshakes,
        vif.b_handshakes,
        vif.ar_handshakes,
        vif.r_handshakes
    };
  endtask

  // Compares the handshakes seen at the port, and their cycles, with those the driver took
  task check_handshakes(int unsigned start_counts[5], int unsigned expected[5], string access);
    int unsigned end_counts[5];
    string channels[5] = '{"AW", "W", "B", "AR", "R"};
    longint unsigned seen_cycles[5];
    longint unsigned driver_cycles[5];
    count_handshakes(end_counts);
    seen_cycles = '{vif.aw_cycle, vif.w_cycle, vif.b_cycle, vif.ar_cycle, vif.r_cycle};
    driver_cycles = '{
        env.bus.last_write_addr_cycle,
        env.bus.last_write_data_cycle,
        env.bus.last_write_resp_cycle,
        env.bus.last_read_addr_cycle,
        env.bus.last_read_resp_cycle
    };
    foreach (channels[i]) begin
      tb_report::check(end_counts[i] - start_counts[i] == expected[i], $sformatf(
                       "%s: %0d %s handshakes at the port, expected %0d",
                       access,
                       end_counts[i] - start_counts[i],
                       channels[i],
                       expected[i]
                       ));
      if (expected[i] != 0)
        tb_report::check(seen_cycles[i] == driver_cycles[i], $sformatf(
                         "%s: %s handshake in cycle %0d at the port, cycle %0d by the driver",
                         access,
                         channels[i],
                         seen_cycles[i],
                         driver_cycles[i]
                         ));
    end
  endtask

  task check_schedule_time();
    bit [31:0] low;
    bit [31:0] high;
    longint unsigned start_stime;
    longint unsigned value;
    start_stime = env.now_stime();
    env.regs.read(REG_STIME_LO, low);
    env.regs.read(REG_STIME_HI, high);
    value = {high[15:0], low};
    tb_report::check(value >= start_stime && value <= (env.bus.last_read_resp_cycle * WORD_BYTES),
                     $sformatf(
                     "STIME %0d outside the window %0d to %0d",
                     value,
                     start_stime,
                     env.bus.last_read_resp_cycle * WORD_BYTES
                     ));
    tb_report::check(value % WORD_BYTES == 0, $sformatf("STIME %0d is not a word boundary", value));
  endtask

  // Reads TOD_SEC, TOD_NS and TOD_FRAC; T must be the model's in a cycle of the TOD_SEC read
  task read_tod(output bit [127:0] seen, output longint unsigned first,
                output longint unsigned last);
    bit [31:0] sec;
    bit [31:0] ns;
    bit [31:0] frac;
    env.regs.read(REG_TOD_SEC, sec);
    first = env.bus.last_read_addr_cycle;
    last  = env.bus.last_read_resp_cycle;
    env.regs.read(REG_TOD_NS, ns);
    env.regs.read(REG_TOD_FRAC, frac);
    seen = tb_tod_model::to_units(sec, ns, frac);
  endtask

  task check_tod_reads();
    bit [127:0] seen;
    longint unsigned first;
    longint unsigned last;
    read_tod(seen, first, last);
    if (env.tod.pending) begin
      if (!env.tod.resolve_read(first, last, seen))
        tb_report::error("[tod] no effect cycle of the last command explains the ToD read");
    end else
      tb_report::check(env.tod.read_matches(first, last, seen), $sformatf(
                       "[tod] ToD read 0x%0h is T of no cycle from %0d to %0d", seen, first, last));
  endtask

  // Pulses i_pps: high in the middle of cycle m, so the edge that starts cycle m+1 sees it first.
  // The capture must be T(m+1); it also finds the effect cycle of a pending command.
  task pps_pulse(int high_cycles = 5);
    longint unsigned pps_cycle;
    bit [31:0] sec;
    bit [31:0] ns;
    bit [31:0] frac;
    bit [127:0] seen;
    @(negedge vif.clk);
    pps_cycle = vif.cyc + 1;
    vif.pps   = 1;
    env.wait_cycles(high_cycles);
    @(negedge vif.clk);
    vif.pps = 0;
    env.wait_cycles(10);
    env.regs.read(REG_PPS_SEC, sec);
    env.regs.read(REG_PPS_NS, ns);
    env.regs.read(REG_PPS_FRAC, frac);
    seen = tb_tod_model::to_units(sec, ns, frac);
    if (env.tod.pending) begin
      if (!env.tod.resolve_capture(pps_cycle, seen))
        tb_report::error(
            $sformatf(
            "[pps] no effect cycle of the last command gives the capture %0d.%09d", sec, ns));
    end else
      tb_report::check(seen == env.tod.at(pps_cycle), $sformatf(
                       "[pps] capture %0d.%09d frac 0x%08x, model T(%0d) 0x%0h",
                       sec,
                       ns,
                       frac,
                       pps_cycle,
                       env.tod.at(
                           pps_cycle
                       )
                       ));
  endtask

  // Writes a ToD command and leaves its effect cycle to be found
  task tod_command(tb_tod_model::command_e kind, bit [31:0] cmd, longint signed a,
                   longint signed b);
    longint unsigned first = vif.cyc;
    env.regs.write(REG_TOD_CMD, cmd);
    env.tod.pend(kind, first, env.bus.last_write_resp_cycle + 16, a, b);
    $display("[tod] %s written, response in cycle %0d", kind.name(), env.bus.last_write_resp_cycle);
  endtask

  // 2. LINE RATE
  task test_line_rate();
    int frames;
    tb_stream_cfg c;
    longint unsigned key;
    longint unsigned span;
    real rate;
    real gap;
    int length;
    int stream_gap;
    int ipg;
    int effective_ipg;
    bit [31:0] inc_frac;
    bit loop;
    bit transport = $test$plusargs("TRANSPORT");
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 100000;
    if (!$value$plusargs("LEN=%d", length)) length = 64;
    if (!$value$plusargs("GAP=%d", stream_gap)) stream_gap = 12;
    if (!$value$plusargs("IPG=%d", ipg)) ipg = 12;
    loop = $test$plusargs("LOOP");
    env.loop_on = loop;
    env.channel.delay_columns = 400;
    env.channel.check_exact = loop;
    setup_traffic();
    // A port clock off its nominal rate: the increment changes, the wire does not
    if ($value$plusargs("INC_FRAC=%h", inc_frac)) begin
      env.regs.write(REG_TOD_INC_FRAC, inc_frac);
      env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                   env.bus.last_write_resp_cycle + 16, longint'({32'd2, inc_frac}), 0);
      env.wait_cycles(20);
      pps_pulse();
      check_tod_reads();
    end
    env.set_port_ipg(ipg);
    effective_ipg = (ipg < 8) ? 8 : ipg;
    c = fixed_gap_cfg(length, stream_gap, frames);
    // UDP checksums over the untagged IPv4 template, whose end signature covers the field
    // below 66 bytes
    if (transport) c.word[W_IP_CTRL] = {18'd0, 6'd14, 5'd0, 3'b101};
    if ($test$plusargs("PCAP"))
      env.tx_sb.open_pcap({env.out_dir, "/line_rate.pcap"}, {env.out_dir, "/line_rate.list"});
    env.program_stream(0, c);
    env.regs.commit_streams();
    key = env.safe_start_key();
    expect_streams('{0}, '{key}, '{frames});
    env.start_stream(0, key);
    env.drain(frames * (length + stream_gap + ipg + 16) / 16 + 20000);
    env.tx_sb.close_pcap();
    env.print_tx_summary();
    if (transport) begin
      int corrected = (length >= 66) ? frames : 0;
      tb_report::check(env.tx_sb.csum_checked == corrected && env.tx_sb.csum_errors == 0, $sformatf(
                       "%0d UDP checksums validated and %0d failed, expected %0d and 0",
                       env.tx_sb.csum_checked,
                       env.tx_sb.csum_errors,
                       corrected
                       ));
      tb_report::check(
          env.model.csum_skip == frames - corrected, $sformatf(
          "model skipped %0d corrections, expected %0d", env.model.csum_skip, frames - corrected));
    end
    tb_report::check(env.tx_sb.matched == frames, $sformatf(
                     "%0d frames sent, model %0d", env.tx_sb.matched, frames));
    tb_report::check(env.tx_sb.dic_max <= 7, "deficit idle count above 7");
    span = env.tx_sb.port_end - env.tx_mon.first_start;
    gap  = real'(env.tx_sb.idle_bytes) / real'(frames - 1);
    rate = real'(frames) / (real'(span + longint'(ipg)) * 0.08e-9);
    $display("[line_rate] idle bytes %0d over %0d gaps, average gap %0.6f bytes",
             env.tx_sb.idle_bytes, frames - 1, gap);
    $display("[line_rate] measured %0.1f frames/s, line rate 148809523.8 frames/s", rate);
    // the gap only averages to PORT_IPG when the keys leave no idle time
    if (stream_gap <= ipg && ipg >= 8)
      tb_report::check(
          env.tx_sb.idle_bytes >= longint'(ipg) * longint'(frames - 1) - 7 &&
                       env.tx_sb.idle_bytes <= longint'(ipg) * longint'(frames - 1) + 7,
          "long-run gap differs from PORT_IPG by more than the DIC bound");
    env.wait_cycles(100);
    tb_report::check(env.tx_mon.frames == frames, "frames after the last expected one");

    // back-to-back records of one stream through the analyzers
    if (loop) begin
      env.check_stream_results(0, 1);
      tb_report::check(env.model.rx_state[0].in_order == 48'(frames), "model lost a record");
      tb_report::check(env.channel.exact_mismatches == 0,
                       "channel did not reproduce the transmit words");
    end
    env.check_port_counters();
  endtask

  // 3. LAUNCH ACCURACY
  task test_launch();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    int n_streams = 24;
    longint unsigned base;
    tb_cfg_stream draw = new();
    env.loop_on = 0;
    setup_traffic();
    draw.limit_length(64, 400);
    draw.limit_period(4000, 40000);
    for (int s = 0; s < n_streams; s++) begin
      tb_stream_cfg c = new();
      draw.draw();
      c.set_rate(draw.period, draw.remainder, (s % 4 == 0) ? 0 : 1000,
                 (s % 3 == 0) ? 1518 : draw.length);
      c.word[W_REPEAT] = 30;
      c.word[W_FIRST_SEQ] = draw.first_seq;
      c.set_builder(1, s % 2, s % 2, s % 4, 42, draw.sig_offset, draw.prbs_seed);
      env.program_stream(s, c);
    end
    env.regs.commit_streams();
    base = env.safe_start_key(2000);
    for (int s = 0; s < n_streams; s++) begin
      longint unsigned key = base + longint'($urandom_range(0, 3000));
      // a key inside the frame of the previous stream
      if (s % 6 == 5) key = keys[$] + 40;
      streams.push_back(s);
      keys.push_back(key);
      counts.push_back(30);
    end
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.drain(400000);
    env.print_tx_summary();
    tb_report::check(env.tx_sb.max_free_error < 8, "launch error on a free port reaches 0.64 ns");
    env.check_port_counters();
  endtask

  // 4. LOOPBACK WITH THE ANALYZER
  task test_loopback();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    bit [31:0] first_seq = 32'hFFFF_FFE0;  // crosses the 32-bit wrap
    int n_streams = 8;
    int frames = 150;
    longint unsigned base;
    tb_cfg_stream draw = new();
    tb_cfg_channel channel = new();
    setup_traffic(4, first_seq);
    channel.delay_min = 300;
    channel.delay_max = 500;
    channel.draw();
    channel.apply(env.channel);
    draw.limit_length(64, 200);
    draw.limit_period(2500, 4000, 100);
    for (int s = 0; s < n_streams; s++) begin
      tb_stream_cfg c = new();
      int length;
      draw.draw();
      // stream 0 puts the last signature byte alone in a word at some columns
      length = (s == 0) ? 129 : draw.length;
      if (s % 2 == 0) c.set_fixed_gap(length, 12 + 150 * n_streams);
      else c.set_rate(draw.period, draw.remainder, 100, length);
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = first_seq;
      c.set_builder(1, 1, s % 2, 0, 42, 4, draw.prbs_seed);
      env.program_stream(s, c);
    end
    env.regs.commit_streams();
    base = env.safe_start_key(1000);
    for (int s = 0; s < n_streams; s++) begin
      streams.push_back(s);
      keys.push_back(base + longint'(97 * s));
      counts.push_back(frames);
    end
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.drain(600000);
    env.print_tx_summary();
    $display("[channel] dropped %0d duplicated %0d reordered %0d corrupted %0d",
             env.channel.dropped, env.channel.duplicated, env.channel.reordered,
             env.channel.corrupted);
    $display("[loopback] %0d good signatures with one byte in the next receive word",
             env.model.sig_split_one);
    tb_report::check(env.model.sig_split_one != 0, "no signature ended alone in a receive word");
    for (int s = 0; s < n_streams; s++) begin
      bit [31:0] sent = env.model.rx_state[s].expected - first_seq;
      env.check_stream_results(s, 1);
      env.check_conservation(s, longint'(sent));
    end
    env.check_port_counters();
  endtask

  // 5. LATENCY ACCURACY
  task test_latency();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    int frames = 8;
    longint unsigned base;
    longint unsigned set_sec = 7;
    longint unsigned set_ns;
    longint unsigned write_cycle;
    real delay_ns;
    setup_traffic(0, 0);
    env.channel.delay_columns = 1000;
    env.channel.spread_streams = 1;
    env.channel.check_exact = 0;

    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = new();
      c.set_rate(30000, 0, 0, 64 + 4 * (s % 16));
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = 0;
      c.set_builder(1, 1, 0, 2, 42, 0, 31'h0);
      env.program_stream(s, c);
    end
    env.regs.commit_streams();
    base = env.safe_start_key(NUM_TX_STREAMS * 40);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      streams.push_back(s);
      keys.push_back(base + longint'(117 * s));
      counts.push_back(frames);
    end
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);

    // ToD set so that a second boundary falls in the middle of the traffic
    set_ns = NS_PER_SEC - ((base + 30000 * frames / 2 - env.now_stime()) / WORD_BYTES) * 256 / 100;
    env.regs.write(REG_TOD_SET_SEC, 32'(set_sec));
    env.regs.write(REG_TOD_SET_NS, 32'(set_ns));
    write_cycle = vif.cyc;
    env.regs.write(REG_TOD_CMD, TOD_CMD_SET);
    env.tod.pend_set(write_cycle, env.bus.last_write_resp_cycle + 16, set_sec, set_ns);
    tb_report::check(env.tx_sb.matched == 0, "traffic started ahead of the ToD SET");

    env.drain(200000);
    env.print_tx_summary();
    tb_report::check(!env.tod.pending, "the ToD SET was never resolved");
    $display("[latency] %0d frames have transmit and receive stamps in different seconds",
             env.model.rollover_frames);
    tb_report::check(env.model.rollover_frames != 0, "no frame crossed the second boundary");

    // every latency in the model equals the channel delay within one column
    delay_ns = real'(env.channel.delay_columns) * real'(env.tod.inc_at(vif.cyc)) / 4.0 /
        4294967296.0;
    for (int s = 0; s < NUM_RX_STREAMS; s++) begin
      tb_rx_state st = env.model.rx_state[s];
      real low = real'(st.lat_min) / 256.0;
      real high = real'(st.lat_max) / 256.0;
      tb_report::check(st.count != 0, $sformatf("[latency] rx stream %0d got no frame", s));
      tb_report::check(low > delay_ns - 0.64 && high < delay_ns + 0.64, $sformatf(
                       "[latency] model stream %0d latency %0.3f to %0.3f ns, channel %0.3f ns",
                       s,
                       low,
                       high,
                       delay_ns
                       ));
    end
    $display("[latency] channel delay %0.3f ns, %0d tracked frames", delay_ns, env.tracked_frames);
    for (int s = 0; s < NUM_RX_STREAMS; s++) env.check_stream_results(s, 0);
    env.check_port_counters();
  endtask

  // 6. DESIGN-REVIEW CASES
  // Two fixed-gap streams share the port and a rate probe runs behind them
  task test_dr1();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base;
    tb_stream_cfg c;
    env.loop_on = 0;
    setup_traffic();
    env.program_stream(0, fixed_gap_cfg(64, 180, 200, 0, 0));
    env.program_stream(1, fixed_gap_cfg(64, 180, 200, 0, 1));
    c = new();
    c.set_rate(6250, 0, 0, 64);
    c.word[W_REPEAT] = 8;
    c.set_builder(1, 1, 0, 2, 42, 0, 31'h0);
    env.program_stream(2, c);
    env.regs.commit_streams();
    base = env.safe_start_key(1000);
    streams = '{0, 1, 2};
    keys = '{base, base + 130, base + 1000};
    counts = '{200, 200, 8};
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.drain(100000);
    env.print_tx_summary();
    tb_report::check(env.tx_sb.max_free_error < 8, "rate probe launched late on a free port");
    env.check_port_counters();
  endtask

  // Commit, stop and restart during traffic: sequences continue without a gap
  task test_dr_commit();
    tb_seq_checker follower;
    tb_stream_cfg a;
    tb_stream_cfg b;
    longint unsigned key;
    setup_traffic();
    env.loop_on = 0;
    follower = new(env.model);
    env.tx_mon.sinks.delete();
    env.tx_mon.sinks.push_back(follower);
    a = fixed_gap_cfg(1518, 400, 0, 100, 3);
    a.word[W_TPL_LEN] = 42;
    env.program_stream(0, a);
    b = new();
    b.set_rate(3000, 0, 0, 128);
    b.word[W_FIRST_SEQ] = 5000;
    b.set_builder(1, 0, 1, 0, 42, 60, 31'h1234);
    env.program_stream(1, b);
    env.regs.commit_streams();
    key = env.safe_start_key();
    env.start_stream(0, key);
    env.start_stream(1, key + 50);
    follower.expect_stream(0, 100, a);
    follower.expect_stream(1, 5000, b);
    env.wait_cycles(3000);

    // new lengths and builder settings, committed in mid-traffic, twice back to back
    for (int round = 0; round < 2; round++) begin
      tb_stream_cfg a2 = a.copy();
      tb_stream_cfg b2 = b.copy();
      a2.word[W_LEN_A] = (round == 0) ? 9216 : 700;
      a2.word[W_LEN_B] = a2.word[W_LEN_A];
      b2.word[W_LEN_A] = (round == 0) ? 200 : 96;
      b2.word[W_LEN_B] = b2.word[W_LEN_A];
      b2.word[W_BLD_CTRL][3:2] = 2'(round);
      env.program_stream(0, a2);
      env.program_stream(1, b2);
      env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
      follower.new_config(0, a2);
      follower.new_config(1, b2);
      env.regs.wait_commit_idle();
      env.wait_cycles(2000);
      a = a2;
      b = b2;
    end

    // back-to-back commits, the second waits for the first; each stream takes its own
    begin
      tb_stream_cfg a2 = a.copy();
      tb_stream_cfg b2 = b.copy();
      a2.word[W_LEN_A] = 1200;
      a2.word[W_LEN_B] = 1200;
      b2.word[W_LEN_A] = 72;
      b2.word[W_LEN_B] = 72;
      env.program_stream(0, a2);
      env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
      follower.new_config(0, a2);
      env.program_stream(1, b2);
      env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
      follower.new_config(1, b2);
      env.regs.wait_commit_idle();
      env.wait_cycles(2000);
      a = a2;
      b = b2;
    end

    // stop and restart
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.wait_cycles(3000);
    follower.expect_stream(1, b.word[W_FIRST_SEQ], b);
    env.start_stream(1, env.safe_start_key());
    env.wait_cycles(4000);
    env.regs.stream_cmd(0, STREAM_OP_STOP);
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.wait_cycles(2000);
    follower.report();
    tb_report::check(follower.frames[0] > 3 && follower.frames[1] > 3,
                     "streams sent too few frames");
  endtask

  // After a state clear, frame 1 arrives ahead of frame 0 and is not lost
  task test_dr_state_clear();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned key;
    setup_traffic(0, 32'h10);
    env.channel.delay_columns = 300;
    env.channel.set_rates(0, 0, 0, 0);
    env.program_stream(0, fixed_gap_cfg(100, 500, 40, 32'h10, 0));
    env.program_stream(1, fixed_gap_cfg(100, 500, 40, 32'h10, 1));
    env.regs.commit_streams();
    env.regs.write(REG_CMD, CMD_RX_STATE_CLEAR);
    env.channel.reorder_permille = 1000;  // the first frame is held behind the second
    key = env.safe_start_key();
    streams = '{0, 1};
    keys = '{key, key + 300};
    counts = '{40, 40};
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.wait_cycles(1000);
    env.channel.reorder_permille = 0;
    env.drain(100000);
    env.print_tx_summary();
    for (int s = 0; s < 2; s++) begin
      env.check_stream_results(s, 1);
      tb_report::check(env.model.rx_state[s].lost == 0, "model counted a loss");
    end
    env.check_port_counters();
  endtask

  // ToD steps of +-1 ms in traffic: schedule-time streams keep their spacing
  task test_dr_tod_step();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned key;
    env.loop_on = 0;
    setup_traffic();
    env.program_stream(0, fixed_gap_cfg(64, 12, 3000, 0, 2));
    env.regs.commit_streams();
    key = env.safe_start_key();
    expect_streams('{0}, '{key}, '{3000});
    env.tx_sb.check_bytes = 0;  // stamps move with the steps
    env.start_stream(0, key);
    env.wait_cycles(1500);
    env.regs.write(REG_TOD_STEP_SEC, 0);
    env.regs.write(REG_TOD_STEP_NS, 1_000_000);
    env.regs.write(REG_TOD_CMD, TOD_CMD_STEP);
    env.wait_cycles(1500);
    env.regs.write(REG_TOD_STEP_SEC, 32'hFFFF_FFFF);
    env.regs.write(REG_TOD_STEP_NS, 999_000_000);
    env.regs.write(REG_TOD_CMD, TOD_CMD_STEP);
    env.drain(50000);
    env.print_tx_summary();
    env.check_port_counters();
  endtask

  // 7. RESETS
  task test_reset_tx();
    longint unsigned key;
    bit [31:0] data;
    env.loop_on = 0;
    setup_traffic();
    env.program_stream(0, fixed_gap_cfg(1000, 12, 0, 0, 3));
    env.regs.commit_streams();
    key = env.safe_start_key();
    expect_streams('{0}, '{key}, '{10000});
    env.start_stream(0, key);
    env.wait_cycles(2000);

    // reset in mid-frame
    env.regs.write(REG_CTRL, 1);
    env.wait_cycles(40);
    tb_report::check(env.tx_mon.aborted == 1, $sformatf(
                     "%0d aborted frames at the reset, expected 1", env.tx_mon.aborted));
    env.tx_sb.expected = {};
    env.tx_sb.reset_port();
    env.regs.stream_cmd(0, STREAM_OP_START, 0, RESP_SLVERR);
    env.regs.read(TEMPLATE_BASE, data, RESP_SLVERR);
    env.regs.check_read(REG_STATUS, 2, 32'h6, "STATUS with TX_RESET");
    env.wait_cycles(100);
    tb_report::check(env.tx_mon.frames == env.tx_sb.matched, "frames during the transmit reset");
    env.regs.write(REG_CTRL, 0);
    env.regs.check_read(TEMPLATE_BASE, env.template_words[0], '1, "template right after TX_RESET",
                        1);
    env.regs.check_read(REG_STREAM_RUNNING, 0, 32'h1, "STREAM_RUNNING after TX_RESET");
    env.wait_cycles(500);
    tb_report::check(env.tx_sb.unexpected == 0, "frames after TX_RESET without a start");

    // restart
    env.program_stream(0, fixed_gap_cfg(256, 20, 300, 7, 1));
    env.regs.commit_streams();
    key = env.safe_start_key();
    expect_streams('{0}, '{key}, '{300});
    env.start_stream(0, key);
    env.drain(100000);
    env.print_tx_summary();
  endtask

  task test_reset_rx();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned key;
    bit [31:0] data;
    setup_traffic();
    env.channel.delay_columns = 200;
    env.program_stream(0, fixed_gap_cfg(128, 300, 600, 0, 0));
    env.program_stream(1, fixed_gap_cfg(200, 300, 600, 0, 1));
    env.regs.commit_streams();
    key = env.safe_start_key();
    streams = '{0, 1};
    keys = '{key, key + 150};
    counts = '{600, 600};
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.wait_cycles(3000);

    // the channel holds its frames while the receive path is in reset. It stops between two
    // frames, and the reset comes more than 16 cycles after the last end, because frames that
    // end closer to the reset may be discarded.
    while (env.channel.out_data.size() != 0) env.wait_cycles(1);
    env.loop_on = 0;
    env.wait_cycles(20);
    env.regs.write(REG_CTRL, 2);
    env.regs.read(env.regs.result_addr(0, R_EXPECTED), data, RESP_SLVERR);
    env.regs.check_read(REG_STATUS, 4, 32'h6, "STATUS with RX_RESET");
    env.regs.write(REG_CTRL, 0);
    env.regs.check_read(env.regs.result_addr(1, R_FILL), 64, 32'h7F, "A right after RX_RESET", 1);
    env.model.rx_state_clear();
    env.wait_cycles(8);
    env.loop_on = 1;
    env.drain(200000);
    env.print_tx_summary();
    for (int s = 0; s < 2; s++) env.check_stream_results(s, 1);
    env.check_port_counters();
  endtask

  task test_reset_whole();
    longint unsigned key;
    bit [31:0] data;
    env.loop_on = 0;
    setup_traffic();
    env.program_stream(0, fixed_gap_cfg(1518, 12, 0, 0, 3));
    env.regs.commit_streams();
    key = env.safe_start_key();
    expect_streams('{0}, '{key}, '{10000});
    env.start_stream(0, key);
    env.wait_cycles(2000);
    env.tx_sb.expected = {};
    env.whole_reset(5);
    env.regs.read(REG_PORT_IPG, data, RESP_OKAY, 1);
    tb_report::check(data[7:0] == 12, "PORT_IPG not at its reset value in cycle 1");
    tb_report::check(env.tx_mon.aborted == 1, $sformatf(
                     "%0d aborted frames at the reset, expected 1", env.tx_mon.aborted));
    env.regs.check_read(REG_STREAM_RUNNING, 0, '1, "STREAM_RUNNING after reset");
    check_schedule_time();
    check_tod_reads();
    env.wait_cycles(2000);
    tb_report::check(env.tx_sb.unexpected == 0, "frames after the whole reset without a start");

    // traffic again
    env.loop_on = 1;
    setup_traffic();
    env.program_stream(0, fixed_gap_cfg(128, 100, 100, 0, 0));
    env.regs.commit_streams();
    key = env.safe_start_key();
    expect_streams('{0}, '{key}, '{100});
    env.start_stream(0, key);
    env.drain(100000);
    env.print_tx_summary();
    env.check_stream_results(0, 1);
    env.check_port_counters();
  endtask

  // 8. ALL STREAMS
  task test_all_streams();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base;
    int frames = 3;
    tb_cfg_stream draw = new();
    setup_traffic(0, 0);
    env.channel.delay_columns = 1300;
    env.channel.check_exact   = 1;
    env.tx_sb.open_pcap({env.out_dir, "/all_streams.pcap"}, {env.out_dir, "/all_streams.list"});
    draw.limit_period(longint'(NUM_TX_STREAMS) * 2400, longint'(NUM_TX_STREAMS) * 2400 + 5000);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = new();
      int kind = s % 8;
      int length;
      int slot = s % 4;
      draw.draw();
      case (kind)
        0: length = 64;
        1: length = 9216;
        2: length = draw.length;
        default: length = (slot == 0) ? 128 : (slot == 1) ? 256 : (slot == 2) ? 64 : 1518;
      endcase
      c.set_rate(draw.period, draw.remainder, 1000, length);
      if (kind == 2) begin
        c.word[W_GEN_CTRL][5:4] = 1;
        c.word[W_LEN_B] = 1518;
        c.word[W_LEN_STEP] = draw.step;
      end
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = draw.first_seq;
      c.set_builder(kind != 5, 1, (s / 8) % 2, slot, (slot == 1) ? 46 : 42, 0, draw.prbs_seed);
      if (kind == 6) c.word[W_BLD_CTRL][1] = 0;
      if (kind == 6) c.word[W_SIG_OFFSET] = (slot == 1) ? 46 : 42;
      if (kind == 7 && s % 32 == 7) c.word[W_SIG_OFFSET] = 2000;  // does not fit
      if (s % 64 == 13) c.word[W_BLD_CTRL][4] = 1;  // FCS error
      if (s % 16 == 8) c.word[W_TPL_LEN] = 100;  // 64-byte frames: template cut at L-4
      env.program_stream(s, c);
    end
    env.regs.commit_streams();
    base = env.safe_start_key(NUM_TX_STREAMS * 40);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      streams.push_back(s);
      keys.push_back(base + longint'($urandom_range(0, 600000)));
      counts.push_back(frames);
    end
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.drain(400000);
    env.tx_sb.close_pcap();
    env.print_tx_summary();
    tb_report::check(env.channel.exact_mismatches == 0,
                     "channel did not reproduce the transmit words");
    for (int s = 0; s < NUM_TX_STREAMS; s += 5) env.check_stream_results(s, 0);
    env.check_port_counters();
  endtask

  // RECEIVE ERRORS
  // Runts, code errors, FCS errors, oversize frames, stamps out of range and untracked streams
  task test_rx_errors();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    int n_streams = 6;
    int frames = 120;
    longint unsigned base;
    setup_traffic(8, 0);
    env.analyzer_config(0, 1000, 8);
    env.channel.delay_columns = 1300;
    env.channel.set_rates(10, 10, 10, 30);
    env.channel.truncate_permille = 30;
    env.channel.code_error_permille = 30;
    env.channel.skew_permille = 40;
    env.channel.untrack_permille = 30;
    for (int s = 0; s < n_streams; s++) begin
      tb_stream_cfg c = new();
      c.set_rate(longint'($urandom_range(9000, 12000)), 0, 0, $urandom_range(64, 1518));
      c.word[W_GEN_CTRL][5:4] = 1;
      c.word[W_LEN_B] = 1518;
      c.word[W_LEN_STEP] = $urandom_range(50, 400);
      c.word[W_REPEAT] = frames;
      c.set_builder(s != 5, 1, s % 2, 0, 42, 8, 31'($urandom));
      env.program_stream(s, c);
    end
    env.regs.commit_streams();
    base = env.safe_start_key(1000);
    for (int s = 0; s < n_streams; s++) begin
      streams.push_back(s);
      keys.push_back(base + longint'(331 * s));
      counts.push_back(frames);
    end
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.drain(400000);
    env.print_tx_summary();
    $display("[channel] runts %0d, code errors %0d, corrupted %0d, skewed %0d, untracked %0d",
             env.channel.truncated, env.channel.code_errors, env.channel.corrupted,
             env.channel.skewed, env.channel.untracked);
    for (int s = 0; s < n_streams; s++) env.check_stream_results(s, 1);
    env.check_port_counters();
  endtask

  // Counter clear keeps the window, so a frame lost before the clear arrives late after it
  task test_rx_clear();
    bit [63:0] value[PC_COUNT];
    bit [31:0] phase_seq[3] = '{32'h7FFF_FFF0, 32'h0, 32'h1234_5678};
    int frames = 80;
    setup_traffic(0, phase_seq[0]);
    env.channel.delay_columns = 300;
    for (int phase = 0; phase < 3; phase++) begin
      int streams[$];
      longint unsigned keys[$];
      int counts[$];
      longint unsigned key;
      for (int s = 0; s < 2; s++)
      env.program_stream(s, fixed_gap_cfg(64 + 40 * s, 600, frames, phase_seq[phase], s));
      env.regs.commit_streams();
      key = env.safe_start_key();
      for (int s = 0; s < 2; s++) begin
        streams.push_back(s);
        keys.push_back(key + longint'(200 * s));
        counts.push_back(frames);
      end
      env.channel.set_rates(40, 20, (phase == 0) ? 50 : (phase == 1) ? 300 : 1000, 0);
      expect_streams(streams, keys, counts);
      foreach (streams[i]) env.start_stream(streams[i], keys[i]);

      // one frame of the first phase is held across the counter clear
      if (phase == 0) begin
        while (env.tx_sb.matched < 2 * frames - 12) env.wait_cycles(1);
        env.channel.park_next = 1;
      end
      if (phase == 1) begin
        while (env.tx_sb.matched < 2 * frames + 20) env.wait_cycles(1);
        env.channel.release_parked();
      end
      env.drain(100000);
      for (int s = 0; s < 2; s++) env.check_stream_results(s, 1);
      if (phase == 1)
        tb_report::check(env.model.rx_state[0].late + env.model.rx_state[1].late != 0,
                         "the held frame was not late in the model");
      if (phase == 0) begin
        env.regs.write(REG_CMD, CMD_RX_COUNT_CLEAR);
        env.model.rx_count_clear();
        phase_seq[1] = phase_seq[0] + 32'(frames);
      end
      if (phase == 1) env.analyzer_config(phase_seq[2], 9216, 0);
    end
    env.print_tx_summary();
    tb_report::check(env.channel.parked_count == 1, "no frame was held across the counter clear");

    // snapshot and clear in one write take the values before the clear
    env.regs.write(REG_CMD, CMD_SNAPSHOT | CMD_PORT_CLEAR);
    env.model.last_second.port_clear(env.last_write_span());
    for (int i = 0; i < PC_COUNT; i++) env.regs.read64(REG_PORT_COUNTERS + 20'(8 * i), value[i]);
    for (int i = 0; i < PC_TX_FRAMES_LAST_SEC; i++)
      tb_report::check(value[i] == env.model.counter[i], $sformatf(
                       "[counters] counter %0d reads %0d with the clear, model %0d",
                       i,
                       value[i],
                       env.model.counter[i]
                       ));
    foreach (env.model.counter[i]) env.model.counter[i] = 0;
    env.check_port_counters();
  endtask

  // TIME OF DAY
  // Commands, increment changes and PPS capture against the ToD model, then transmit stamps
  task test_tod();
    bit [63:0] inc;
    longint unsigned key;
    int mask;
    if (!$value$plusargs("TOD_MASK=%d", mask)) mask = 15;  // 1 SET, 2 STEP, 4 increment, 8 SLEW
    env.loop_on = 0;
    setup_traffic();
    repeat (3) check_tod_reads();
    env.regs.check_read(REG_TOD_STATUS, 0, 32'h2, "PPS_SEEN before a pulse");
    pps_pulse();

    // SET
    if (mask[0]) begin
      env.regs.write(REG_TOD_SET_SEC, 32'd1000);
      env.regs.write(REG_TOD_SET_NS, 32'd999_999_000);
      tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, 1000, 999_999_000);
      env.wait_cycles(20);
      pps_pulse();
      repeat (2) check_tod_reads();
    end

    // STEP forward and back
    if (mask[1]) begin
      env.regs.write(REG_TOD_STEP_SEC, 32'd2);
      env.regs.write(REG_TOD_STEP_NS, 32'd999_000_001);
      tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, 2, 999_000_001);
      env.wait_cycles(20);
      pps_pulse();
      check_tod_reads();
      env.regs.write(REG_TOD_STEP_SEC, 32'hFFFF_FFFF);
      env.regs.write(REG_TOD_STEP_NS, 32'd500);
      tod_command(tb_tod_model::CMD_STEP, TOD_CMD_STEP, -1, 500);
      env.wait_cycles(20);
      pps_pulse();
      check_tod_reads();
    end

    // increment
    if (mask[2]) begin
      inc = {32'd2, 32'h9000_0001};
      env.regs.write(REG_TOD_INC_FRAC, inc[31:0]);
      env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                   env.bus.last_write_resp_cycle + 16, longint'(inc), 0);
      env.wait_cycles(20);
      pps_pulse();
      repeat (2) check_tod_reads();
    end

    // SLEW, negative then positive
    if (mask[3]) begin
      env.regs.write(REG_TOD_SLEW_FRAC, 32'hF000_0000);
      env.regs.write(REG_TOD_SLEW_CYCLES, 300);
      tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, -64'sh1000_0000, 300);
      env.wait_cycles(20);
      env.regs.check_read(REG_TOD_STATUS, 1, 32'h1, "SLEW_ACTIVE during a slew");
      env.wait_cycles(400);
      env.regs.check_read(REG_TOD_STATUS, 0, 32'h1, "SLEW_ACTIVE after a slew");
      pps_pulse();
      check_tod_reads();
      env.regs.write(REG_TOD_SLEW_FRAC, 32'h0123_4567);
      env.regs.write(REG_TOD_SLEW_CYCLES, 1000);
      tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, 64'sh0123_4567, 1000);
      env.wait_cycles(1100);
      pps_pulse();
      check_tod_reads();
    end

    env.regs.check_read(REG_TOD_STATUS, 2, 32'h2, "PPS_SEEN after the pulses");

    // stamps after all of it
    env.program_stream(0, fixed_gap_cfg(128, 500, 200, 0, 0));
    env.regs.commit_streams();
    key = env.safe_start_key();
    expect_streams('{0}, '{key}, '{200});
    env.start_stream(0, key);
    env.drain(100000);
    env.print_tx_summary();
    check_tod_reads();
  endtask

  // STREAM CONTROL
  // ENABLE in every mode, repeat, stop, STREAM_RUNNING, ALL and a start key behind the lead
  task test_stream_ctrl();
    tb_stream_cfg c;
    longint unsigned key;
    tb_tx_desc plan[$];
    env.loop_on = 0;
    setup_traffic();
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      env.regs.write(STREAM_TABLE_BASE + 20'(s * STREAM_STRIDE), 0);
      env.model.cfg[s].word[W_GEN_CTRL] = 0;
    end
    env.program_stream(0, fixed_gap_cfg(100, 200, 20, 0, 0));
    c = fixed_gap_cfg(100, 200, 20, 0, 0);
    c.word[W_GEN_CTRL][8] = 0;
    env.program_stream(1, c);
    c = fixed_gap_cfg(100, 200, 20, 0, 0);
    c.word[W_GEN_CTRL][1:0] = 2;
    c.word[W_GEN_CTRL][8] = 0;
    env.program_stream(2, c);
    c.word[W_GEN_CTRL][1:0] = 3;
    env.program_stream(3, c);
    c = new();
    c.set_rate(3000, 1, 3, 80);
    c.word[W_REPEAT] = 0;
    c.set_builder(1, 1, 1, 1, 46, 0, 31'h55);
    env.program_stream(4, c);
    env.regs.commit_streams();

    // starts of streams without ENABLE are ignored in every mode
    key = env.safe_start_key();
    for (int s = 1; s <= 3; s++) env.start_stream(s, key);
    expect_streams('{0, 4}, '{key, key + 50}, '{20, 1000});
    env.start_stream(0, key);
    env.start_stream(4, key + 50);
    env.regs.check_read(REG_STREAM_RUNNING, 32'h11, '1, "STREAM_RUNNING after the starts");
    while (env.tx_sb.matched < 30) env.wait_cycles(1);
    env.wait_cycles(300);
    env.regs.check_read(REG_STREAM_RUNNING, 32'h10, '1, "STREAM_RUNNING after the repeat count");

    // stop: released frames still leave, nothing after
    env.regs.stream_cmd(4, STREAM_OP_STOP);
    env.regs.check_read(REG_STREAM_RUNNING, 0, '1, "STREAM_RUNNING after the stop");
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(4);
    tb_report::check(env.tx_sb.expected.size() == 0, "stream 0 did not finish");
    env.wait_cycles(1000);
    tb_report::check(env.tx_sb.unexpected == 0, "frames after the stop");

    // ALL with a start key in the past: the first key is the command time plus the lead
    env.regs.set_start_key(0);
    env.model.plan_stream(0, env.now_stime() + START_LEAD_BYTES, 20, plan);
    env.model.plan_stream(4, env.now_stime() + START_LEAD_BYTES, 1000, plan);
    foreach (plan[i]) plan[i].floating = 1;
    tb_model::sort_plan(plan);
    foreach (plan[i]) env.tx_sb.expected.push_back(plan[i]);
    env.regs.stream_cmd(0, STREAM_OP_START, 1);
    env.regs.check_read(REG_STREAM_RUNNING, 32'h11, '1, "STREAM_RUNNING after ALL start");
    while (env.tx_sb.matched < 60) env.wait_cycles(1);
    env.regs.stream_cmd(0, STREAM_OP_STOP, 1);
    for (int w = 0; w < 8; w++)
      env.regs.check_read(REG_STREAM_RUNNING + 20'(4 * w), 0, '1, "STREAM_RUNNING after ALL stop");
    env.wait_cycles(1500);
    env.tx_sb.trim_stream(4);
    env.wait_cycles(500);
    tb_report::check(env.tx_sb.expected.size() == 0 && env.tx_sb.unexpected == 0,
                     "frames missing or extra after ALL stop");

    // a start key inside the lead acts as the command time plus the lead
    plan = {};
    env.regs.set_start_key(env.now_stime() + START_LEAD_BYTES / 2);
    env.model.plan_stream(0, env.now_stime() + START_LEAD_BYTES, 20, plan);
    foreach (plan[i]) plan[i].floating = 1;
    foreach (plan[i]) env.tx_sb.expected.push_back(plan[i]);
    env.regs.stream_cmd(0, STREAM_OP_START);
    env.drain(20000);
    env.print_tx_summary();
    env.check_port_counters();
  endtask

  // A fast rate stream and a second stream keyed between its frames leave in key order
  task test_dr6();
    int streams[$];
    longint unsigned keys[$];
    int counts[$];
    longint unsigned base;
    tb_stream_cfg c;
    env.loop_on = 0;
    setup_traffic();
    c = new();
    c.set_rate(125, 0, 0, 64);  // 10 ns
    c.word[W_REPEAT] = 400;
    c.set_builder(1, 1, 0, 2, 42, 0, 31'h0);
    env.program_stream(3, c);
    c = new();
    c.set_rate(1013, 7, 10, 64);
    c.word[W_REPEAT] = 50;
    c.set_builder(1, 1, 1, 2, 42, 0, 31'h7);
    env.program_stream(9, c);
    env.regs.commit_streams();
    base = env.safe_start_key(1000);
    streams = '{3, 9};
    keys = '{base, base + 60};
    counts = '{400, 50};
    expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
    env.drain(100000);
    env.print_tx_summary();
    tb_report::check(env.tx_sb.max_free_error < 8, "a launch on a free port reached 0.64 ns");
    env.check_port_counters();
  endtask

  `include "tb_tests_fbld.svh"
endclass
