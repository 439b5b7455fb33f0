// Time of day against a model of the specification: host view, column stamps,
// commands, PPS capture, second tick and schedule time.
module tb_tod;
  timeunit 1ns; timeprecision 1ps;
  import vt_pkg::*;

  localparam longint unsigned FRAC_ONE = 64'd1 << 32;
  localparam longint unsigned SECOND = 64'd1_000_000_000 << 32;  // ns and fraction
  localparam longint unsigned INC_RESET = {24'd0, INC_NS_DEFAULT, INC_FRAC_DEFAULT};
  localparam int CMD_WINDOW = 16;
  localparam int COL_FILL = 3;  // cycles after reset before the column views are valid
  localparam int HISTORY = 1 << 16;

  // MODEL TIME
  typedef struct {
    int unsigned     sec;
    longint unsigned nf;   // ns * 2^32 + fraction
  } mtime_t;

  function automatic mtime_t add_nf(input mtime_t value, input longint unsigned amount);
    mtime_t result;
    result = value;
    result.nf += amount;
    while (result.nf >= SECOND) begin
      result.nf -= SECOND;
      result.sec++;
    end
    return result;
  endfunction

  function automatic mtime_t from_tod(input tod_t value);
    mtime_t result;
    result.sec = value.sec;
    result.nf  = {value.ns, value.frac};
    return result;
  endfunction

  function automatic string show(input mtime_t value);
    return $sformatf("%0d s %0d ns %08h", value.sec, value.nf >> 32, value.nf[31:0]);
  endfunction

  // DUT
  logic       clk;
  logic       rst_n;
  logic       pps;
  tod_ctrl_t  ctrl;
  tod_stat_t  stat;
  stime_t     stime;
  ts_t        tx_col_ts [COL_N];
  rx_ts_t     rx_col_ts [COL_N];
  logic       sec_tick;
  gate_time_t gate_time;
  logic       jump_go;
  logic       jump;

  vt_tod u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_pps      (pps),
      .i_ctrl     (ctrl),
      .o_stat     (stat),
      .o_stime    (stime),
      .o_tx_col_ts(tx_col_ts),
      .o_rx_col_ts(rx_col_ts),
      .o_sec_tick (sec_tick),
      .o_gate_time(gate_time),
      .i_jump_go  (jump_go),
      .o_jump     (jump)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // MODEL STATE
  mtime_t t_hist[HISTORY];
  longint unsigned inc_hist[HISTORY];  // increment from cycle n to n+1
  ts_t tx_seen[HISTORY][COL_N];
  gate_time_t gate_seen[HISTORY];
  int gate_checks;
  int gate_unwrapped;  // gate columns seen at 10^9 ns or more
  int cur;
  int errors;
  longint unsigned inc_base;
  longint signed slew_val;
  int unsigned slew_left;
  bit pps_last;
  int pps_cycle;
  int pps_checks;
  tod_stat_t stat_last;
  int ticks;
  int latency_max;

  typedef enum int {
    CMD_SET,
    CMD_STEP,
    CMD_SLEW,
    CMD_INC
  } cmd_e;

  typedef struct {
    bit              active;
    int              issued;
    mtime_t          set_to;
    int unsigned     step_sec;
    longint unsigned step_nf;
    longint signed   slew;
    int unsigned     slew_cycles;
    longint unsigned inc;
  } pend_t;

  pend_t pend[4];
  pend_t inc_queue[$];  // increment changes written behind pend[CMD_INC]

  // SET and STEP mirror: a command waits until jump_go allows it, applies in
  // that cycle f and reaches the host view in cycle f + JUMP_LAG.
  localparam int JUMP_LAG = 14;

  typedef struct {
    int              apply_at;
    int              issued;
    bit              set;
    mtime_t          set_to;
    int unsigned     step_sec;
    longint unsigned step_nf;
  } jump_t;

  bit    jm_pend;
  jump_t jm_cmd;
  bit    jm_fire_prev;
  int    jm_merge_at;  // cycle of a STEP merged into the waiting command
  int    jumps_merged;
  jump_t jm_flight[$];
  int    jumps_applied;
  int    jumps_replaced;
  int    jump_wait_cycles;  // cycles with a command held by jump_go

  function automatic bit same(input mtime_t a, input mtime_t b);
    return a.sec == b.sec && a.nf == b.nf;
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("cycle %0d: %s", cur, text);
  endfunction

  function automatic void applied(input cmd_e cmd);
    if (cur - pend[cmd].issued > latency_max) latency_max = cur - pend[cmd].issued;
    pend[cmd].active = 1'b0;
  endfunction

  // Increment changes take effect one by one in write order, so a change
  // written inside the window of the one before waits behind it.
  function automatic void next_inc();
    if (inc_queue.size() != 0) pend[CMD_INC] = inc_queue.pop_front();
    else pend[CMD_INC].active = 1'b0;
  endfunction

  // HOST VIEW
  // A pending command may take effect in any one cycle of its window. The
  // model takes it in the cycle whose time matches it, and otherwise requires
  // the plain increment.
  function automatic void check_now(input mtime_t got);
    mtime_t          prev;
    mtime_t          want;
    longint unsigned slew_part;
    longint unsigned inc_eff;
    if (cur == 0) begin
      inc_base  = INC_RESET;
      slew_left = 0;
      slew_val  = 0;
      foreach (pend[cmd]) pend[cmd].active = 1'b0;
      inc_queue.delete();
      jm_pend = 1'b0;
      jm_fire_prev = 1'b0;
      jm_merge_at = -10;
      jm_flight.delete();
      if (jump) fail("jump marked in the reset cycle");
      t_hist[0] = '{sec: 0, nf: 0};
      if (!same(got, t_hist[0])) fail($sformatf("time after reset %s", show(got)));
      return;
    end

    prev = t_hist[(cur-1)%HISTORY];
    slew_part = (slew_left > 0) ? longint'(slew_val) : 0;
    inc_eff = inc_base + slew_part;
    want = add_nf(prev, inc_eff);

    if ((jm_flight.size() != 0) && (jm_flight[0].apply_at == cur)) begin
      if (jm_flight[0].set) begin
        want = jm_flight[0].set_to;
      end else begin
        want = add_nf(want, jm_flight[0].step_nf);
        want.sec += jm_flight[0].step_sec;
      end
      if (!jump) fail("SET or STEP reached the host view without o_jump");
      jumps_applied++;
      void'(jm_flight.pop_front());
    end else if (jump) begin
      fail("o_jump without a SET or STEP");
    end
    if (pend[CMD_SLEW].active && pend[CMD_SLEW].slew_cycles > 0) begin
      longint unsigned slewed;
      slewed = inc_base + longint'(pend[CMD_SLEW].slew);
      if (same(got, add_nf(prev, slewed)) && !same(got, want)) begin
        want = got;
        inc_eff = slewed;
        slew_val = pend[CMD_SLEW].slew;
        slew_left = pend[CMD_SLEW].slew_cycles;
        applied(CMD_SLEW);
      end
    end
    // A change to the increment in use cannot be seen.
    while (pend[CMD_INC].active && pend[CMD_INC].inc == inc_base) next_inc();
    if (pend[CMD_INC].active) begin
      longint unsigned changed;
      changed = pend[CMD_INC].inc + slew_part;
      if (same(got, add_nf(prev, changed)) && !same(got, want)) begin
        want = got;
        inc_eff = changed;
        inc_base = pend[CMD_INC].inc;
        applied(CMD_INC);
        next_inc();
      end
    end

    if (!same(got, want)) fail($sformatf("time %s, expected %s", show(got), show(want)));
    t_hist[cur%HISTORY] = got;
    inc_hist[(cur-1)%HISTORY] = inc_eff;
    if (slew_left > 0) slew_left--;

    foreach (pend[cmd]) begin
      if (pend[cmd].active && cur - pend[cmd].issued > CMD_WINDOW) begin
        if (cmd == CMD_SLEW && pend[cmd].slew_cycles == 0) begin
          pend[cmd].active = 1'b0;
        end else begin
          fail($sformatf("command %0d of cycle %0d never took effect", cmd, pend[cmd].issued));
          if (cmd == CMD_INC) next_inc();
          else pend[cmd].active = 1'b0;
        end
      end
    end
  endfunction

  // Wait flag, then the apply of the waiting command in this cycle, then a
  // new command, in the order the unit takes them
  function automatic void check_jump();
    if (stat.jump_wait !== (jm_pend || (jm_flight.size() != 0))) begin
      fail($sformatf(
           "TOD_WAIT %0b, expected %0b", stat.jump_wait, jm_pend || (jm_flight.size() != 0)));
    end
    if (jm_pend && !jump_go) jump_wait_cycles++;
    // A merge holds the apply for the two cycles after the STEP.
    if (jm_pend && jump_go && !jm_fire_prev && (cur > jm_merge_at + 2)) begin
      jm_cmd.apply_at = cur + JUMP_LAG;
      if (cur == jm_cmd.issued + 1) begin
        if (jm_cmd.apply_at - jm_cmd.issued > CMD_WINDOW) fail("SET or STEP later than its window");
        if (jm_cmd.apply_at - jm_cmd.issued > latency_max)
          latency_max = jm_cmd.apply_at - jm_cmd.issued;
      end
      jm_flight.push_back(jm_cmd);
      jm_pend = 1'b0;
      jm_fire_prev = 1'b1;
    end else begin
      jm_fire_prev = 1'b0;
    end
    // A SET replaces a waiting command and a STEP adds to it, which equals
    // both in write order.
    if (ctrl.step && !ctrl.set && jm_pend) begin
      jumps_merged++;
      jm_merge_at   = cur;
      jm_cmd.issued = cur;
      if (jm_cmd.set) begin
        jm_cmd.set_to = add_nf(jm_cmd.set_to, {ctrl.step_ns, 32'd0});
        jm_cmd.set_to.sec += ctrl.step_sec;
      end else begin
        jm_cmd.step_nf += {ctrl.step_ns, 32'd0};
        if (jm_cmd.step_nf >= SECOND) begin
          jm_cmd.step_nf -= SECOND;
          jm_cmd.step_sec++;
        end
        jm_cmd.step_sec += ctrl.step_sec;
      end
    end else if (ctrl.set || ctrl.step) begin
      if (jm_pend) jumps_replaced++;
      jm_pend = 1'b1;
      jm_cmd.issued = cur;
      jm_cmd.set = ctrl.set;
      jm_cmd.set_to = '{ctrl.set_sec, {ctrl.set_ns, 32'd0}};
      jm_cmd.step_sec = ctrl.step_sec;
      jm_cmd.step_nf = {ctrl.step_ns, 32'd0};
    end
  endfunction

  // COLUMN TIMES
  function automatic mtime_t column(input int cycle, input int col);
    return add_nf(t_hist[cycle%HISTORY], longint'(col) * (inc_hist[cycle%HISTORY] >> 2));
  endfunction

  function automatic void check_columns();
    if (cur >= COL_FILL) begin
      for (int col = 0; col < COL_N; col++) begin
        mtime_t want;
        want = column(cur - RX_STAMP_LAG, col);
        if (rx_col_ts[col].sec != want.sec || rx_col_ts[col].ns != want.nf[63:32] ||
            rx_col_ts[col].frac != want.nf[31:24]) begin
          string want_text = show(want);
          fail($sformatf(
               "rx column %0d: %0d s %0d ns %02h, expected %s",
               col,
               rx_col_ts[col].sec,
               rx_col_ts[col].ns,
               rx_col_ts[col].frac,
               want_text
               ));
        end
      end
    end

    for (int col = 0; col < COL_N; col++) tx_seen[cur%HISTORY][col] = tx_col_ts[col];

    // The stamp for the word TX_STAMP_LEAD cycles on needs that word's
    // increment, known one cycle after it.
    if (cur - TX_STAMP_LEAD - 1 >= COL_FILL) begin
      int stamp_cycle;
      stamp_cycle = cur - TX_STAMP_LEAD - 1;
      for (int col = 0; col < COL_N; col++) begin
        mtime_t want;
        ts_t    got;
        want = column(stamp_cycle + TX_STAMP_LEAD, col);
        if (want.nf[31]) want = add_nf(want, FRAC_ONE);
        got = tx_seen[stamp_cycle%HISTORY][col];
        if (got.sec != want.sec || got.ns != want.nf[63:32]) begin
          string want_text = show(want);
          fail($sformatf(
               "tx column %0d of cycle %0d: %0d s %0d ns, expected %s",
               col,
               stamp_cycle,
               got.sec,
               got.ns,
               want_text
               ));
        end
      end
    end
  endfunction

  // The gate view of cycle n is the word TX_GATE_LEAD cycles on, with each
  // column's nanoseconds allowed past 10^9 in the seconds of column 0.
  function automatic void check_gate();
    int view_cycle;
    gate_seen[cur%HISTORY] = gate_time;
    view_cycle = cur - TX_GATE_LEAD - 1;
    if (view_cycle < 0) return;
    for (int col = 0; col < COL_N; col++) begin
      mtime_t     want;
      mtime_t     got;
      gate_time_t view;
      view = gate_seen[view_cycle%HISTORY];
      want = column(view_cycle + TX_GATE_LEAD, col);
      got.sec = view.sec;
      got.nf = {view.col[col].ns[view.col[col].carry], view.col[col].frac};
      if (view.col[col].ns[view.col[col].carry] >= 33'(NS_PER_SEC)) gate_unwrapped++;
      got = add_nf(got, 0);
      for (int carry = 1; carry < GATE_CARRY_N; carry++) begin
        if (view.col[col].ns[carry] != view.col[col].ns[0] + carry) begin
          fail($sformatf("gate column %0d, cycle %0d: sum for carry %0d", col, view_cycle, carry));
        end
      end
      if (col == 0 && view.col[col].carry != 0) fail("gate column 0 with a fraction carry");
      if (!same(got, want) || view.sec_next != view.sec + 1) begin
        string got_text = show(got);
        string want_text = show(want);
        fail($sformatf(
             "gate column %0d of cycle %0d: %s (seconds %0d and %0d), expected %s",
             col,
             view_cycle,
             got_text,
             view.sec,
             view.sec_next,
             want_text
             ));
      end
    end
    gate_checks++;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (cur >= 0) begin
      check_now(from_tod(stat.now));
      if (stime !== STIME_W'(32 * longint'(cur)) || stat.stime !== stime) begin
        fail($sformatf("schedule time %0d", stime));
      end
      if (sec_tick !== (cur > 0 && t_hist[cur%HISTORY].sec != t_hist[(cur-1)%HISTORY].sec)) begin
        fail($sformatf("second tick %0b", sec_tick));
      end
      if (sec_tick) ticks++;
      check_columns();
      check_gate();

      if (pps_cycle >= 0 && cur == pps_cycle + PPS_SYNC_LAG) begin
        if (!stat.pps_seen || !same(from_tod(stat.pps), t_hist[pps_cycle%HISTORY])) begin
          fail($sformatf(
               "PPS %s, expected %s", show(from_tod(stat.pps)), show(t_hist[pps_cycle%HISTORY])));
        end
        pps_checks++;
      end else if (cur == 0) begin
        if (stat.pps_seen || stat.pps != '0) fail("PPS capture not cleared by the reset");
      end else if (stat.pps_seen != stat_last.pps_seen || stat.pps != stat_last.pps) begin
        fail($sformatf("PPS captured %s without a rising edge", show(from_tod(stat.pps))));
      end
      stat_last = stat;

      check_jump();
      if (ctrl.slew) begin
        pend[CMD_SLEW] = '{active: 1, issued: cur, default: 0};
        pend[CMD_SLEW].slew = longint'($signed(ctrl.slew_frac));
        pend[CMD_SLEW].slew_cycles = ctrl.slew_cycles;
      end
    end

    if (rst_n && pps && !pps_last && cur >= 0) pps_cycle = cur + 1;
    pps_last = pps;
    if (!rst_n) pps_cycle = -1;
    cur = rst_n ? cur + 1 : 0;
  end

  // STIMULUS
  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic pulse_set(input int unsigned sec, input int unsigned ns);
    ctrl.set_sec = sec;
    ctrl.set_ns  = ns;
    ctrl.set     = 1'b1;
    @(negedge clk);
    ctrl.set = 1'b0;
  endtask

  task automatic set_inc(input logic [INC_NS_W-1:0] ns, input logic [FRAC_W-1:0] frac);
    pend_t change;
    ctrl.inc_ns = ns;
    ctrl.inc_frac = frac;
    change = '{active: 1, issued: cur, default: 0};
    change.inc = 64'({ns, frac});
    if (pend[CMD_INC].active) inc_queue.push_back(change);
    else pend[CMD_INC] = change;
    @(negedge clk);
  endtask

  task automatic pulse_step(input int unsigned sec, input int unsigned ns);
    ctrl.step_sec = sec;
    ctrl.step_ns  = ns;
    ctrl.step     = 1'b1;
    @(negedge clk);
    ctrl.step = 1'b0;
  endtask

  // Host fields changed without a command, which a waiting command ignores
  task automatic scramble_fields();
    ctrl.set_sec  = $urandom;
    ctrl.set_ns   = $urandom % 1_000_000_000;
    ctrl.step_sec = $urandom;
    ctrl.step_ns  = $urandom % 1_000_000_000;
  endtask

  // SET and STEP held back by jump_go, replaced while they wait, mixed with
  // SLEW and increment changes that never wait
  task automatic jump_waits(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      jump_go = 1'b0;
      if ($urandom % 2 == 0) pulse_set($urandom % 8, $urandom % 1_000_000_000);
      else pulse_step($urandom_range(0, 2) - 1, $urandom % 1_000_000_000);
      cycles($urandom_range(0, 40));
      case ($urandom % 6)
        0:       pulse_set($urandom % 8, 999_999_000 + $urandom % 1000);
        1:       pulse_step(0, $urandom % 1_000_000);
        2:       scramble_fields();
        3:       set_inc(INC_NS_W'($urandom_range(2, 3)), $urandom);
        4: begin
          ctrl.slew_frac   = $urandom;
          ctrl.slew_cycles = $urandom_range(1, 100);
          ctrl.slew        = 1'b1;
          @(negedge clk);
          ctrl.slew = 1'b0;
        end
        default: ;
      endcase
      cycles($urandom_range(CMD_WINDOW + 4, 300));
      case ($urandom % 5)
        // A STEP written in the cycle in which the waiting command applies
        2: begin
          jump_go = 1'b1;
          pulse_step(0, $urandom % 1_000_000_000);
        end
        // One cycle of jump_go
        0: begin
          jump_go = 1'b1;
          @(negedge clk);
          jump_go = 1'b0;
          cycles(CMD_WINDOW + 4);
        end
        // jump_go toggling, with a command written while one is in flight
        1: begin
          jump_go = 1'b1;
          cycles($urandom_range(1, 6));
          pulse_step(0, $urandom % 1_000_000_000);
          repeat (40) begin
            jump_go = 1'($urandom % 2);
            @(negedge clk);
          end
        end
        default: jump_go = 1'b1;
      endcase
      jump_go = 1'b1;
      cycles(CMD_WINDOW + 4);
      if (round % 10 == 5) set_inc(INC_NS_DEFAULT, INC_FRAC_DEFAULT);
    end
  endtask

  task automatic reset_block(input int length);
    rst_n = 1'b0;
    ctrl = '0;
    jump_go = 1'b1;
    ctrl.inc_ns = INC_NS_DEFAULT;
    ctrl.inc_frac = INC_FRAC_DEFAULT;
    cycles(length);
    rst_n = 1'b1;
  endtask

  // Raises PPS at a random point inside a cycle and drops it later.
  task automatic pps_pulse();
    @(posedge clk);
    if ($urandom % 2 == 0) #0.4;
    else #1.3;
    pps = 1'b1;
    cycles(3 + $urandom % 20);
    pps = 1'b0;
  endtask

  // PPS high or low through a block reset, rising a given number of cycles
  // after the reset is asserted (never when negative). Only a low sample at
  // one edge and a high one at the next make a capture.
  task automatic pps_reset_case(input int rise_cycle, input bit high_before);
    pps = high_before;
    fork
      reset_block(4);
      begin
        if (rise_cycle >= 0) begin
          if (high_before) begin
            cycles(rise_cycle);
            pps = 1'b0;
          end else begin
            cycles(rise_cycle + 1);
          end
          cycles(1);
          pps = 1'b1;
        end
      end
    join
    cycles(30);
    pps = 1'b0;
    cycles(10);
  endtask

  // PPS rising at a given delay after a clock edge, in every cycle phase
  task automatic pps_phase(input realtime delay);
    @(posedge clk);
    #(delay);
    pps = 1'b1;
    cycles(5);
    pps = 1'b0;
    cycles(CMD_WINDOW);
  endtask

  initial begin
    cur = -1;
    errors = 0;
    pps = 1'b0;
    pps_last = 1'b0;
    pps_cycle = -1;
    pps_checks = 0;
    ticks = 0;
    latency_max = 0;
    jumps_applied = 0;
    jumps_replaced = 0;
    jumps_merged = 0;
    jump_wait_cycles = 0;
    gate_checks = 0;
    gate_unwrapped = 0;
    reset_block(4);
    cycles(50);

    // An access in the first cycle after reset, then default running
    reset_block(3);
    pulse_set(5, 999_999_000);
    cycles(600);

    // PPS across a block reset and at every phase of the clock
    pps_reset_case(-1, 1'b1);
    pps_reset_case(-1, 1'b0);
    for (int rise = 0; rise < 8; rise++) begin
      pps_reset_case(rise, 1'b1);
      pps_reset_case(rise, 1'b0);
    end
    for (int step = 1; step < 20; step++) pps_phase(0.1 * step);

    for (int round = 0; round < 120; round++) begin
      case ($urandom % 7)
        0:       pulse_set($urandom, 999_999_000 + $urandom % 1000);
        1: begin
          ctrl.step_sec = $urandom_range(0, 4) - 2;
          ctrl.step_ns  = $urandom % 1_000_000_000;
          ctrl.step     = 1'b1;
          @(negedge clk);
          ctrl.step = 1'b0;
        end
        2: begin
          // Another slew amount each time, so a restart can be told apart.
          logic [31:0] amount;
          do amount = $urandom; while (amount == ctrl.slew_frac);
          ctrl.slew_frac   = amount;
          ctrl.slew_cycles = ($urandom % 8 == 0) ? 0 : $urandom_range(1, 200);
          if (slew_left > 0 && ctrl.slew_cycles == 0) ctrl.slew_cycles = 1;
          ctrl.slew = 1'b1;
          @(negedge clk);
          ctrl.slew = 1'b0;
        end
        3:       set_inc(INC_NS_W'($urandom_range(1, 255)), $urandom);
        4:       set_inc(INC_NS_DEFAULT, INC_FRAC_DEFAULT);
        5:       pps_pulse();
        default: pulse_set($urandom % 16, $urandom % 1_000_000_000);
      endcase
      cycles($urandom_range(CMD_WINDOW + 4, 300));
      if (round % 12 == 6) begin
        pps_pulse();
        cycles(CMD_WINDOW);
      end
      if (round == 60) begin
        // Reset in mid-run with a slew active, then a command at once
        reset_block(2);
        pulse_set(1, 999_990_000);
        cycles(40);
      end
    end
    cycles(40);

    // SET and STEP waits, SET and STEP written together, and a block reset
    // while a command waits
    jump_waits(60);
    ctrl.set_sec = 3;
    ctrl.set_ns = 999_999_990;
    ctrl.step_sec = 1;
    ctrl.step_ns = 5;
    ctrl.set = 1'b1;
    ctrl.step = 1'b1;
    @(negedge clk);
    ctrl.set  = 1'b0;
    ctrl.step = 1'b0;
    cycles(CMD_WINDOW + 4);
    jump_go = 1'b0;
    pulse_step(1, 0);
    cycles(50);
    reset_block(3);
    cycles(100);
    jump_waits(10);
    cycles(40);

    if (gate_unwrapped == 0) fail("no gate column past 10^9 ns");
    if (jumps_applied < 50 || jumps_replaced < 5 || jumps_merged < 5 || jump_wait_cycles < 1000) begin
      fail($sformatf(
           "too few waits: %0d applied, %0d replaced, %0d merged, %0d cycles held",
           jumps_applied,
           jumps_replaced,
           jumps_merged,
           jump_wait_cycles
           ));
    end
    if (pps_checks < 5 || ticks < 20 || latency_max == 0) begin
      fail($sformatf("too little seen: %0d PPS, %0d ticks", pps_checks, ticks));
    end
    $display(
        "tb_tod: %0d cycles, %0d PPS captures, %0d second ticks, command latency %0d, %0d errors",
        cur, pps_checks, ticks, latency_max, errors);
    $display("tb_tod: %0d gate views checked, %0d columns past 10^9 ns", gate_checks,
             gate_unwrapped);
    $display(
        "tb_tod: %0d SET and STEP applied, %0d replaced and %0d merged while waiting, %0d cycles held",
        jumps_applied, jumps_replaced, jumps_merged, jump_wait_cycles);
    if (errors != 0) $fatal(1, "tb_tod FAILED");
    $display("tb_tod PASSED");
    $display("RESULT: PASS");
    $finish;
  end

endmodule
