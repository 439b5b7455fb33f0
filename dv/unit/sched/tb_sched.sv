// Unit testbench of the stream scheduler against a model of the key sequence.
module tb_sched;
  import vt_pkg::*;

  // The model computes in 64-bit integers and masks to the field widths.
  /* verilator lint_off WIDTHEXPAND */

  localparam int STREAMS = TX_STREAMS;
  localparam longint unsigned KEY_MASK = (64'd1 << STIME_W) - 1;
  localparam longint unsigned SEQ_MASK = (64'd1 << SEQ_W) - 1;
  localparam longint unsigned LOOKAHEAD = LOOKAHEAD_BYTES;
  localparam longint unsigned START_LEAD = START_LEAD_BYTES;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  // Lead the builder and encoder are given ahead of a launch: the window of
  // 512 cycles less 256 cycles for regenerating every stream after a commit.
  localparam longint unsigned BUILD_LEAD = 256 * WORD_BYTES;

  // CONFIGURATION RECORD
  typedef struct {
    bit              enable;
    int unsigned     mode;
    int unsigned     len_mode;
    int unsigned     len_a;
    int unsigned     len_b;
    int unsigned     len_step;
    int unsigned     gap;
    longint unsigned period;
    longint unsigned rem;
    longint unsigned den;
    longint unsigned repeat_count;
    longint unsigned first_seq;
    int unsigned     burst_len;
    longint unsigned burst_gap;
    bit [31:0]       len_seed;
    bit              start_at;
    bit              stop_at;
    tod_t            start_time;
    tod_t            stop_time;     // fraction ignored
    tod_t            abs_period;
  } stream_cfg_t;

  // Length mix table, shared by every stream
  typedef struct {
    int unsigned len[MIX_ENTRIES];
    int unsigned weight[MIX_ENTRIES];
  } mix_t;

  function automatic mix_t reset_mix();
    mix_t mix;
    int unsigned sizes[MIX_ENTRIES] = '{64, 128, 256, 512, 888, 1024, 1280, 1518};
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      mix.len[i] = sizes[i];
      mix.weight[i] = 1;
    end
    return mix;
  endfunction

  function automatic mix_cfg_t mix_port(mix_t mix);
    mix_cfg_t port;
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      port.len[i] = LEN_W'(mix.len[i]);
      port.weight[i] = MIX_WEIGHT_W'(mix.weight[i]);
    end
    return port;
  endfunction

  // Length generator: 16 steps per frame with the taps of x^32+x^22+x^2+x+1
  function automatic bit [31:0] lfsr_step(bit [31:0] state);
    for (int i = 0; i < 16; i++) begin
      state = {state[30:0], state[31] ^ state[21] ^ state[1] ^ state[0]};
    end
    return state;
  endfunction

  function automatic bit [31:0] seed_of(bit [31:0] seed);
    return (seed == 0) ? 32'd1 : seed;
  endfunction

  function automatic logic [TBL_ROW_W-1:0] cfg_row(stream_cfg_t cfg);
    logic [TBL_ROW_W-1:0] row;
    row = '0;
    row[1:0] = 2'(cfg.mode);
    row[5:4] = 2'(cfg.len_mode);
    row[8] = cfg.enable;
    row[32*1+:14] = 14'(cfg.len_a);
    row[32*2+:14] = 14'(cfg.len_b);
    row[32*3+:14] = 14'(cfg.len_step);
    row[32*4+:24] = 24'(cfg.gap);
    row[32*5+:32] = 32'(cfg.period);
    row[32*6+:16] = 16'(cfg.period >> 32);
    row[32*7+:32] = 32'(cfg.rem);
    row[32*8+:32] = 32'(cfg.den);
    row[32*9+:32] = 32'(cfg.repeat_count);
    row[32*10+:32] = 32'(cfg.first_seq);
    row[32*11+:32] = 32'(cfg.burst_len);
    row[32*12+:32] = 32'(cfg.burst_gap);
    row[32*13+:32] = cfg.len_seed;
    row[32*14+:32] = {30'd0, cfg.stop_at, cfg.start_at};
    row[512+32*0+:32] = cfg.start_time.sec;
    row[512+32*1+:32] = cfg.start_time.ns;
    row[512+32*2+:32] = cfg.start_time.frac;
    row[512+32*3+:32] = cfg.stop_time.sec;
    row[512+32*4+:32] = cfg.stop_time.ns;
    row[512+32*5+:32] = cfg.abs_period.sec;
    row[512+32*6+:32] = cfg.abs_period.ns;
    row[512+32*7+:32] = cfg.abs_period.frac;
    // reserved words read back as written
    row[32*15+:32] = 32'hA5A5_0000 | 32'(cfg.gap);
    return row;
  endfunction

  function automatic stream_cfg_t idle_cfg();
    stream_cfg_t cfg;
    cfg.enable = 1'b0;
    cfg.mode = 0;
    cfg.len_mode = 0;
    cfg.len_a = 64;
    cfg.len_b = 64;
    cfg.len_step = 0;
    cfg.gap = 12;
    cfg.period = 0;
    cfg.rem = 0;
    cfg.den = 0;
    cfg.repeat_count = 0;
    cfg.first_seq = 0;
    cfg.burst_len = 1;
    cfg.burst_gap = 12;
    cfg.len_seed = 1;
    cfg.start_at = 0;
    cfg.stop_at = 0;
    cfg.start_time = '0;
    cfg.stop_time = '0;
    cfg.abs_period = '0;
    return cfg;
  endfunction

  // TIME OF DAY
  // The time of day is kept as one count of 2^-32 ns, wide enough for any test.
  localparam longint unsigned NS_PER_SEC_TB = 1_000_000_000;

  function automatic tod_t tod_of(longint unsigned count);
    tod_t            value;
    longint unsigned ns;
    ns         = count >> 32;
    value.sec  = 32'(ns / NS_PER_SEC_TB);
    value.ns   = 32'(ns % NS_PER_SEC_TB);
    value.frac = count[31:0];
    return value;
  endfunction

  function automatic longint unsigned units_of(tod_t value);
    return ((longint'(value.sec) * NS_PER_SEC_TB + longint'(value.ns)) << 32) | value.frac;
  endfunction

  // Schedule time of the first column at or after a time, given the time and
  // schedule time of one word and the increment: column k of a word is k
  // quarter increments after it.
  function automatic longint unsigned column_key(
      longint unsigned word_key, longint unsigned word_units, longint unsigned target,
      longint unsigned increment);
    longint unsigned distance;
    longint unsigned words;
    longint unsigned quarter;
    if (target <= word_units) return word_key;
    distance = target - word_units;
    quarter  = increment >> 2;
    words    = distance / increment;
    for (int k = 0; k < 4; k++) begin
      if (words * increment + k * quarter >= distance)
        return (word_key + 32 * words + 8 * k) & KEY_MASK;
    end
    return (word_key + 32 * (words + 1)) & KEY_MASK;
  endfunction

  function automatic bit key_earlier(longint unsigned a, longint unsigned b);
    return (((a - b) & KEY_MASK) >> (STIME_W - 1)) != 0;
  endfunction

  function automatic int unsigned clamp_len(int unsigned len);
    if (len < FRAME_MIN) return FRAME_MIN;
    if (len > FRAME_MAX) return FRAME_MAX;
    return len;
  endfunction

  // Length of a frame that draws from the given generator state
  function automatic int unsigned draw_len(stream_cfg_t cfg, int unsigned len_raw, bit [31:0] state,
                                           mix_t mix);
    longint unsigned draw;
    longint unsigned total;
    longint unsigned point;
    longint unsigned bound;
    int unsigned     len;
    draw = state[15:0];
    len  = len_raw;
    if (cfg.len_mode == LEN_RANDOM) begin
      len = cfg.len_a;
      if (cfg.len_b >= cfg.len_a) len = cfg.len_a + ((draw * (cfg.len_b - cfg.len_a + 1)) >> 16);
    end else if (cfg.len_mode == LEN_WEIGHTED) begin
      total = 0;
      for (int i = 0; i < MIX_ENTRIES; i++) total += mix.weight[i];
      point = (draw * total) >> 16;
      bound = 0;
      len   = cfg.len_a;
      for (int i = 0; i < MIX_ENTRIES; i++) begin
        bound += mix.weight[i];
        if (point < bound) begin
          len = mix.len[i];
          break;
        end
      end
    end
    return clamp_len(len);
  endfunction

  bit trace;  // +trace prints every command, commit and frame

  // REFERENCE MODEL
  // Per stream, the frame expected next, written from the transmit rules of
  // the interface specification.
  class stream_model;
    stream_cfg_t cfg;
    bit running;
    bit any;
    longint unsigned key;
    int unsigned len_raw;
    longint unsigned seq;
    longint unsigned acc;
    longint unsigned released;
    longint unsigned last_key;
    int unsigned last_len_raw;
    longint unsigned last_seq;
    int unsigned last_len;
    bit [31:0] lfsr;  // generator after the last released frame
    int unsigned pos;  // burst position after the last released frame
    longint unsigned bursts;
    bit restart_pending;
    longint unsigned restart_key;
    longint unsigned earlier_keys[$];  // starts overtaken by a later start
    bit stop_pending;
    longint unsigned stop_limit;
    bit time_stop;  // a stop key applies
    longint unsigned time_stop_key;
    stream_model old_run;  // the run before a start that a stop overtook
    longint unsigned old_run_end;  // first key of the run after it

    function new();
      cfg = idle_cfg();
      running = 0;
      restart_pending = 0;
      stop_pending = 0;
    endfunction

    // Absolute-time mode is not built, so its start is ignored.
    function bit startable();
      return cfg.enable && (cfg.mode < MODE_ABSOLUTE);
    endfunction

    function void restart(longint unsigned first_key);
      running = 1;
      any = 0;
      key = first_key;
      len_raw = cfg.len_a;
      seq = cfg.first_seq;
      acc = 0;
      released = 0;
      stop_pending = 0;
      lfsr = seed_of(cfg.len_seed);
      pos = 0;
      bursts = 0;
    endfunction

    function bit repeat_done();
      if (cfg.repeat_count == 0) return 0;
      if (cfg.mode == MODE_BURST) return bursts >= cfg.repeat_count;
      return released >= cfg.repeat_count;
    endfunction

    // Burst position after a released frame
    function void burst_step();
      bit ends;
      if (cfg.mode != MODE_BURST) begin
        pos = 0;
        return;
      end
      ends = (pos + 1 >= ((cfg.burst_len == 0) ? 1 : cfg.burst_len));
      pos  = ends ? 0 : pos + 1;
      if (ends) bursts++;
    endfunction

    function int unsigned next_len_raw(int unsigned len);
      if ((cfg.len_mode == LEN_STEPPED) && (len + cfg.len_step <= cfg.len_b) &&
          (len + cfg.len_step >= cfg.len_a)) begin
        return len + cfg.len_step;
      end
      return cfg.len_a;
    endfunction

    // Key, length and sequence of the frame after a released one.
    function void follow(longint unsigned rel_key, int unsigned rel_len, int unsigned rel_len_raw,
                         longint unsigned rel_seq);
      longint unsigned gap;
      longint unsigned carry;
      carry = 0;
      if (cfg.mode == MODE_RATE) begin
        acc = acc + cfg.rem;
        if ((cfg.den != 0) && (acc >= cfg.den)) begin
          acc   = acc - cfg.den;
          carry = 1;
        end
        acc = acc & 64'hFFFF_FFFF;
        key = (rel_key + cfg.period + carry) & KEY_MASK;
      end else begin
        // a burst position of 0 after a frame means that it ended its burst
        gap = ((cfg.mode == MODE_BURST) && (pos == 0)) ? cfg.burst_gap : cfg.gap;
        key = (rel_key + 8 + rel_len + gap) & KEY_MASK;
      end
      len_raw = next_len_raw(rel_len_raw);
      seq = (rel_seq + 1) & SEQ_MASK;
    endfunction

    function void commit(stream_cfg_t new_cfg);
      cfg = new_cfg;
      if (!running) return;
      if (repeat_done()) begin
        running = 0;
        return;
      end
      acc = 0;
      if (any) begin
        follow(last_key, last_len, last_len_raw, last_seq);
      end else begin
        len_raw = cfg.len_a;
        seq = cfg.first_seq;
        lfsr = seed_of(cfg.len_seed);
      end
    endfunction
  endclass

  class scoreboard;
    stream_model     streams      [    STREAMS];
    stream_cfg_t     pending_cfg  [          $] [STREAMS];
    mix_t            pending_mix  [          $];
    mix_t            mix;
    bit              pending_bank [          $];
    bit              bank;
    longint unsigned frames;
    longint unsigned lengths      [FRAME_MAX+1];
    longint unsigned clamps;
    longint unsigned errors;
    bit              order_valid;
    longint unsigned order_key;
    int unsigned     order_stream;
    longint unsigned min_margin;
    bit              check_margin;

    function new();
      for (int s = 0; s < STREAMS; s++) streams[s] = new();
      bank = 0;
      mix = reset_mix();
      frames = 0;
      clamps = 0;
      errors = 0;
      order_valid = 0;
      min_margin = 64'hFFFF_FFFF;
      check_margin = 0;
    endfunction

    // Set by the testbench each cycle: the time of day and its increment
    longint unsigned now_key;
    longint unsigned now_units;
    longint unsigned increment;

    function longint unsigned time_key(tod_t value);
      return column_key(now_key, now_units, units_of(value), increment);
    endfunction

    function void fail(string msg);
      errors++;
      $error("scoreboard: %s", msg);
    endfunction

    function void reset_all();
      for (int s = 0; s < STREAMS; s++) begin
        streams[s].running = 0;
        streams[s].restart_pending = 0;
        streams[s].earlier_keys.delete();
        streams[s].stop_pending = 0;
        streams[s].old_run = null;
      end
      order_valid = 0;
    endfunction

    function void apply_commit();
      for (int s = 0; s < STREAMS; s++) begin
        // A restart ahead of the commit has taken effect by now. Starts it
        // overtook sent nothing, since their frames would have come before
        // the commit.
        if (streams[s].restart_pending) begin
          streams[s].restart_pending = 0;
          streams[s].earlier_keys.delete();
          streams[s].restart(streams[s].restart_key);
        end
        streams[s].commit(pending_cfg[0][s]);
      end
      bank = pending_bank[0];
      mix  = pending_mix[0];
      void'(pending_mix.pop_front());
      void'(pending_cfg.pop_front());
      void'(pending_bank.pop_front());
      order_valid = 0;
    endfunction

    function void on_start(int unsigned stream, longint unsigned first_key);
      stream_model m;
      m = streams[stream];
      // a timed start keys frame 0 at the first column at or after the start time
      if (m.cfg.start_at && key_earlier(first_key, time_key(m.cfg.start_time))) begin
        first_key = time_key(m.cfg.start_time);
      end
      m.time_stop = m.cfg.stop_at;
      m.time_stop_key = time_key(m.cfg.stop_time);
      if (streams[stream].startable()) begin
        // frames of a start that is still pending may come before the new one acts
        if (streams[stream].restart_pending) begin
          streams[stream].earlier_keys.push_back(streams[stream].restart_key);
        end
        streams[stream].restart_pending = 1;
        streams[stream].restart_key = first_key;
      end
    endfunction

    function void on_stop(int unsigned stream, longint unsigned now);
      stream_model m;
      m = streams[stream];
      // an earlier start has taken effect, and its first frames may still come
      streams[stream].earlier_keys.delete();
      // Frames of the run before that start, released ahead of it, may still
      // wait at the output, so that run is kept for keys before the new one.
      m.old_run = null;
      if (m.restart_pending && (m.running || m.stop_pending)) begin
        m.old_run = new m;
        m.old_run.restart_pending = 0;
        m.old_run.earlier_keys.delete();
        m.old_run.old_run = null;
        m.old_run_end = m.restart_key;
        if (m.running) begin
          m.old_run.stop_pending = 1;
          m.old_run.stop_limit = (now + LOOKAHEAD + 32 * 16) & KEY_MASK;
          m.old_run.running = 0;
        end
      end
      if (streams[stream].restart_pending) begin
        streams[stream].restart_pending = 0;
        streams[stream].restart(streams[stream].restart_key);
      end
      if (streams[stream].running) begin
        streams[stream].stop_pending = 1;
        streams[stream].stop_limit = (now + LOOKAHEAD + 32 * 16) & KEY_MASK;
        streams[stream].running = 0;
      end
    endfunction

    function void on_desc(tx_desc_t desc, longint unsigned now);
      stream_model            m;
      longint unsigned        key;
      longint unsigned        margin;
      bit                     continuation;
      bit              [31:0] lfsr_next;
      int unsigned            len;
      m   = streams[desc.stream];
      key = desc.key;
      if (m.old_run != null) begin
        if (key_earlier(key, m.old_run_end)) begin
          m = m.old_run;
        end else begin
          m.old_run = null;
        end
      end

      while ((pending_bank.size() != 0) && (desc.bank == pending_bank[0])) begin
        apply_commit();
      end
      if (desc.bank != bank) begin
        fail($sformatf("stream %0d frame from bank %0d, expected %0d", desc.stream, desc.bank, bank
             ));
      end

      while ((m.earlier_keys.size() != 0) && !key_earlier(
          key, m.earlier_keys[0]
      )) begin
        m.restart(m.earlier_keys.pop_front());
        order_valid = 0;
      end
      if (m.restart_pending && !key_earlier(key, m.restart_key)) begin
        m.earlier_keys.delete();
        m.restart_pending = 0;
        m.restart(m.restart_key);
        // the new sequence may restart below the last released key
        order_valid = 0;
      end

      if (m.time_stop && !key_earlier(key, m.time_stop_key)) begin
        fail($sformatf(
             "stream %0d seq %0d key %0d at or after its stop key %0d",
             desc.stream,
             desc.seq,
             key,
             m.time_stop_key
             ));
      end

      continuation = m.stop_pending && !key_earlier(m.stop_limit, key);
      if (!m.running && !continuation) begin
        fail($sformatf("frame of idle stream %0d key %0d seq %0d", desc.stream, key, desc.seq));
        return;
      end

      if (order_valid && (key_earlier(
              key, order_key
          ) || ((key == order_key) && (desc.stream < order_stream)))) begin
        fail($sformatf(
             "order: stream %0d key %0d after stream %0d key %0d",
             desc.stream,
             key,
             order_stream,
             order_key
             ));
      end
      order_valid = 1;
      order_key = key;
      order_stream = desc.stream;

      if (key_earlier((now + LOOKAHEAD) & KEY_MASK, key)) begin
        fail($sformatf("stream %0d key %0d past the lookahead at %0d", desc.stream, key, now));
      end

      if (desc.seq != 32'(m.seq)) begin
        fail($sformatf("stream %0d seq %0d expected %0d", desc.stream, desc.seq, m.seq));
      end
      lfsr_next = lfsr_step(m.lfsr);
      len = draw_len(m.cfg, m.len_raw, lfsr_next, mix);
      if (desc.len != 14'(len)) begin
        fail($sformatf(
             "stream %0d seq %0d len %0d expected %0d", desc.stream, desc.seq, desc.len, len));
      end
      if (key != m.key) begin
        if (key_earlier(m.key, key) && !key_earlier(now, key)) begin
          clamps++;
        end else begin
          fail($sformatf(
               "stream %0d seq %0d key %0d expected %0d", desc.stream, desc.seq, key, m.key));
        end
      end

      if (trace && check_margin && (key_earlier(key, now + 8192))) begin
        $display("late: stream %0d seq %0d key %0d now %0d", desc.stream, desc.seq, key, now);
      end
      if (check_margin) begin
        margin = (key - now) & KEY_MASK;
        if (key_earlier(key, now)) margin = 0;
        if (margin < min_margin) min_margin = margin;
      end

      m.any = 1;
      m.last_key = key;
      m.last_len_raw = m.len_raw;
      m.last_len = len;
      m.last_seq = m.seq;
      m.released++;
      m.lfsr = lfsr_next;
      m.burst_step();
      m.follow(key, len, m.len_raw, m.seq);
      if (m.repeat_done()) begin
        m.running = 0;
      end
      lengths[desc.len]++;
      frames++;
    endfunction
  endclass

  // DUT
  logic                             clk;
  logic                             rst_n;
  stime_t                           stime;
  stream_cmd_t                      cmd;
  logic                             commit;
  logic                             gen_bank;
  logic                             cache_fill;
  tbl_req_t                         tbl_req;
  tbl_rsp_t                         tbl_rsp;
  logic                             cmd_ready;
  logic                             desc_valid;
  tx_desc_t                         desc;
  logic                             desc_ready;
  logic            [TX_STREAMS-1:0] running;
  mix_cfg_t                         mix;
  tod_t                             tod;
  logic            [          39:0] increment;
  longint unsigned                  tod_units;
  logic                             jump_wait;
  logic                             jump_go;
  logic                             cache_fill_held;
  logic                             jump;
  logic                             gate_launch;
  logic            [  TX_SID_W-1:0] skip_sel;
  logic            [          31:0] skip_count;

  vt_sched u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_stime         (stime),
      .i_cmd           (cmd),
      .o_cmd_ready     (cmd_ready),
      .i_commit        (commit),
      .i_gen_bank      (gen_bank),
      .o_cache_fill    (cache_fill),
      .o_tbl_req       (tbl_req),
      .i_tbl_rsp       (tbl_rsp),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .i_desc_ready    (desc_ready),
      .o_running       (running),
      .i_mix           (mix),
      .i_tod           (tod),
      .i_inc_ns        (increment[39:32]),
      .i_inc_frac      (increment[31:0]),
      .i_slew_active   (1'b0),
      .i_slew_frac     (32'd0),
      .i_jump_wait     (jump_wait),
      .o_jump_go       (jump_go),
      .i_jump          (jump),
      .i_gate_launch   (gate_launch),
      .i_abs_skip_sel  (skip_sel),
      .o_abs_skip_count(skip_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The register unit qualifies this with the scheduler's reset.
  assign cache_fill_held = cache_fill && rst_n;

  // TESTBENCH STATE
  scoreboard sb;
  logic [TBL_ROW_W-1:0] table_rows[2][STREAMS];
  stream_cfg_t shadow_cfg[STREAMS];
  mix_t shadow_mix;
  longint unsigned cycle;
  longint unsigned stime_count;
  int unsigned ready_percent;
  int unsigned grant_percent;
  bit grant_one_in_four;
  longint unsigned rsp_due[$];
  logic [TX_SID_W-1:0] rsp_row_q[$];
  bit rsp_bank_q[$];
  longint unsigned desc_cycles[$];
  bit cmd_request;
  stream_cmd_t cmd_next;
  bit commit_request;
  int unsigned quiet_cycles;
  longint unsigned commit_cycle;
  bit hold_reset;
  bit whole_reset;
  int unsigned jump_countdown;  // cycles from the apply to the new base
  longint unsigned jump_step;  // added to the time of day, modulo 2^64
  longint unsigned jump_go_cycle;
  longint unsigned gated_due[$];  // time-of-day keys of gated frames not yet started
  bit any_key_valid;
  longint unsigned any_key;
  bit abs_on[STREAMS];  // checked by the absolute-time model

  function automatic bit commit_allowed();
    return !(cache_fill_held && !whole_reset);
  endfunction

  // A commit drives i_commit until the next falling edge. The stimulus can
  // also call it directly to place a commit in the current cycle.
  function automatic void write_commit();
    commit   = 1'b1;
    gen_bank = !gen_bank;
    for (int s = 0; s < STREAMS; s++) begin
      table_rows[gen_bank][s] = cfg_row(shadow_cfg[s]);
    end
    mix = mix_port(shadow_mix);
    sb.pending_cfg.push_back(shadow_cfg);
    sb.pending_mix.push_back(shadow_mix);
    sb.pending_bank.push_back(gen_bank);
    commit_cycle = cycle;
    quiet_cycles = 0;
    if (trace) $display("%0d: commit to bank %0d", cycle, gen_bank);
  endfunction

  // CYCLE DRIVER
  // Inputs change on the falling edge. A descriptor is counted when valid and
  // ready meet at the next rising edge.
  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);

    rst_n = !hold_reset;
    if (hold_reset && whole_reset) begin
      stime_count = 0;
    end else begin
      stime_count++;
    end
    stime = STIME_W'(stime_count * WORD_BYTES);
    if (hold_reset && whole_reset) begin
      tod_units = 0;
    end else begin
      tod_units += increment;
    end
    // A SET or STEP applies in the first cycle it is allowed and reaches the
    // time of day 14 cycles later, as the time-of-day unit does it.
    jump = 1'b0;
    if (jump_countdown != 0) begin
      jump_countdown--;
      if (jump_countdown == 0) begin
        tod_units = tod_units + jump_step;
        jump = 1'b1;
        jump_wait = 1'b0;
      end
    end else if (jump_wait && jump_go) begin
      jump_countdown = 14;
      jump_go_cycle  = cycle;
    end
    tod = tod_of(tod_units);

    // A gated frame starts once the time of day reaches its key.
    gate_launch = 1'b0;
    if ((gated_due.size() != 0) && (tod_units >= gated_due[0])) begin
      gate_launch = 1'b1;
      void'(gated_due.pop_front());
    end
    if (hold_reset) begin
      gated_due.delete();
    end

    sb.now_key = stime;
    sb.now_units = tod_units;
    sb.increment = increment;

    // commit, held as the register unit holds it after a transmit reset
    commit = 1'b0;
    if (commit_request && commit_allowed()) begin
      commit_request = 0;
      write_commit();
    end

    // table read port
    tbl_rsp = '0;
    if ((rsp_due.size() != 0) && (rsp_due[0] == cycle)) begin
      tbl_rsp.rvalid = 1'b1;
      tbl_rsp.bank   = rsp_bank_q[0];
      tbl_rsp.rdata  = table_rows[rsp_bank_q[0]][rsp_row_q[0]];
      void'(rsp_due.pop_front());
      void'(rsp_row_q.pop_front());
      void'(rsp_bank_q.pop_front());
    end
    if (grant_one_in_four) begin
      tbl_rsp.ready = {2{(cycle % 4) != 0}};
    end else begin
      tbl_rsp.ready = {2{$urandom_range(99) < grant_percent}};
    end

    // stream command
    cmd = '0;
    if (cmd_request) begin
      cmd_request = 0;
      cmd = cmd_next;
      cmd.valid = 1'b1;
      if (trace)
        $display(
            "%0d: command op %0d all %0d stream %0d start key %0d stime %0d",
            cycle,
            cmd_next.op,
            cmd_next.all,
            cmd_next.stream,
            cmd_next.start_key,
            stime
        );
      for (int s = 0; s < STREAMS; s++) begin
        if (cmd_next.all || (cmd_next.stream == TX_SID_W'(s))) begin
          if (cmd_next.op == SCMD_START) begin
            // a start key of 0 asks for no key of its own
            sb.on_start(s, ((cmd_next.start_key == '0) || key_earlier(
                        cmd_next.start_key, stime + START_LEAD
                        )) ? (stime + START_LEAD) & KEY_MASK : cmd_next.start_key);
          end else if (cmd_next.op == SCMD_STOP) begin
            sb.on_stop(s, stime);
          end
        end
      end
    end

    // descriptor sink
    desc_ready = ($urandom_range(99) < ready_percent);
    if (!rst_n) begin
    end else if (desc_valid && desc_ready) begin
      if (trace)
        $display(
            "%0d: frame stream %0d seq %0d len %0d key %0d stime %0d",
            cycle,
            desc.stream,
            desc.seq,
            desc.len,
            desc.key,
            stime
        );
      if (desc.tod_gate) gated_due.push_back(units_of(desc.tod_key));
      if (abs_on[desc.stream]) begin
        abs_on_desc(desc);
      end else begin
        check_gate(desc);
        sb.on_desc(desc, stime);
      end
      any_key_valid = 1;
      any_key = desc.key;
      desc_cycles.push_back(cycle);
    end

    // a commit is settled once the descriptors released before it are out
    if (desc_valid) begin
      quiet_cycles = 0;
    end else begin
      quiet_cycles++;
    end
    if ((sb.pending_bank.size() != 0) && (quiet_cycles >= 8) && (cycle >= commit_cycle + 8)) begin
      sb.apply_commit();
    end
  end

  // A request is taken at the rising edge, as the scheduler samples it, and
  // not in a cycle of reset, as the register unit holds it. After a reset
  // edge the descriptor queue and the command queue are empty.
  bit reset_edge;

  always @(posedge clk) begin
    if (reset_edge && desc_valid) sb.fail("descriptor valid after a reset edge");
    if (reset_edge && !cmd_ready) sb.fail("command queue not empty after a reset edge");
    reset_edge = !rst_n;
    if (rst_n && tbl_req.req && tbl_rsp.ready[tbl_req.bank]) begin
      rsp_due.push_back(cycle + TBL_RD_LAT);
      rsp_row_q.push_back(tbl_req.row);
      rsp_bank_q.push_back(gen_bank);
    end
  end

  // STIMULUS TASKS
  // The stimulus thread acts just after the driver on each falling edge.
  task automatic tick();
    @(negedge clk);
    #1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) tick();
  endtask

  task automatic send_cmd(stream_op_e op, bit all, int unsigned stream, longint unsigned start_key);
    while (sb.pending_bank.size() != 0) tick();
    cmd_next = '0;
    cmd_next.op = op;
    cmd_next.all = all;
    cmd_next.stream = TX_SID_W'(stream);
    cmd_next.start_key = STIME_W'(start_key);
    cmd_request = 1;
    tick();
    wait_cycles(4);
  endtask

  task automatic do_commit();
    while (sb.pending_bank.size() != 0) tick();
    commit_request = 1;
    tick();
    while (commit_request || (sb.pending_bank.size() != 0)) tick();
  endtask

  task automatic wait_refresh();
    wait_cycles(4);
    while (tbl_req.req) tick();
    wait_cycles(4);
  endtask

  task automatic apply_reset(bit whole, int unsigned cycles);
    whole_reset = whole;
    hold_reset  = 1;
    tick();
    sb.reset_all();
    wait_cycles(cycles);
    rsp_due.delete();
    rsp_row_q.delete();
    rsp_bank_q.delete();
    sb.pending_cfg.delete();
    sb.pending_mix.delete();
    sb.pending_bank.delete();
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned waited;
    bit          busy;
    waited = 0;
    busy   = 1;
    while (busy && (waited < limit)) begin
      tick();
      waited++;
      busy = 0;
      for (int s = 0; s < STREAMS; s++) begin
        if (sb.streams[s].running || sb.streams[s].restart_pending) busy = 1;
      end
    end
    if (busy) sb.fail($sformatf("streams still running after %0d cycles", limit));
  endtask

  task automatic stop_all();
    send_cmd(SCMD_STOP, 1, 0, 0);
    wait_cycles(40);
    if (running != '0) sb.fail($sformatf("streams running after a stop of every stream"));
    for (int s = 0; s < STREAMS; s++) begin
      sb.streams[s].stop_pending = 0;
    end
  endtask

  function automatic real release_interval(int unsigned first, int unsigned last);
    if (desc_cycles.size() <= last) return 1.0e9;
    return real'(desc_cycles[last] - desc_cycles[first]) / real'(last - first);
  endfunction

  function automatic stream_cfg_t random_cfg();
    stream_cfg_t cfg;
    cfg = idle_cfg();
    cfg.enable = ($urandom_range(99) < 92);
    cfg.mode = ($urandom_range(99) < 30) ? 2 : $urandom_range(1);
    cfg.len_mode = $urandom_range(3);
    cfg.len_a = ($urandom_range(9) == 0) ? $urandom_range(80) : 40 + $urandom_range(1500);
    cfg.len_b = ($urandom_range(9) == 0) ? 9000 + $urandom_range(1000) :
        cfg.len_a + $urandom_range(600);
    cfg.len_step = $urandom_range(200);
    cfg.gap = 200 + $urandom_range(4000);
    cfg.period = 1500 + $urandom_range(9000);
    cfg.den = ($urandom_range(3) == 0) ? 0 : 1 + $urandom_range(1000);
    cfg.rem = (cfg.den == 0) ? $urandom_range(50) : $urandom_range(32'(cfg.den) - 1);
    cfg.repeat_count = ($urandom_range(2) == 0) ? 0 : 1 + $urandom_range(60);
    cfg.first_seq = ($urandom_range(3) == 0) ? 32'hFFFF_FFF0 + $urandom_range(15) : $urandom;
    cfg.burst_len = ($urandom_range(4) == 0) ? 0 : 1 + $urandom_range(6);
    cfg.burst_gap = 200 + $urandom_range(30000);
    cfg.len_seed = ($urandom_range(7) == 0) ? 0 : $urandom;
    return cfg;
  endfunction

  // TESTS
  int unsigned     first_desc;
  real             interval;
  longint unsigned frames_before;
  string           test_name;  // +test=, all by default
  longint unsigned wrap_start_key;  // +wrap_start_key=, stream 0's start key in the wrap test

  task automatic clear_cfg();
    for (int s = 0; s < STREAMS; s++) shadow_cfg[s] = idle_cfg();
  endtask

  // 64-byte frames at a 12-byte gap, one release every 2.625 cycles. Each
  // frame must leave within eight cycles of entering the window.
  task automatic test_line_rate();
    clear_cfg();
    shadow_cfg[0].enable = 1;
    shadow_cfg[0].len_a = 64;
    shadow_cfg[0].gap = 12;
    do_commit();
    wait_refresh();
    frames_before   = sb.frames;
    sb.check_margin = 1;
    sb.min_margin   = 64'hFFFF_FFFF;
    send_cmd(SCMD_START, 0, 0, 0);
    while (sb.frames < frames_before + 20000) tick();
    sb.check_margin = 0;
    $display("line rate: %0d frames, least lead at release %0d bytes (window %0d), clamps %0d",
             sb.frames - frames_before, sb.min_margin, LOOKAHEAD, sb.clamps);
    if (sb.min_margin + 8 * WORD_BYTES < LOOKAHEAD) sb.fail("line rate: release fell behind");
    if (sb.clamps != 0) sb.fail("line rate: clamped keys");
    stop_all();
  endtask

  // Keys closer than the release rate, so the queue always has work. One
  // stream alone and 64 streams must both reach one release per two cycles.
  task automatic test_capacity();
    clear_cfg();
    shadow_cfg[1].enable = 1;
    shadow_cfg[1].mode = MODE_RATE;
    shadow_cfg[1].period = 8;
    shadow_cfg[1].repeat_count = 3000;
    do_commit();
    wait_refresh();
    first_desc = desc_cycles.size();
    send_cmd(SCMD_START, 0, 1, 0);
    wait_idle(20000);
    interval = release_interval(first_desc + 100, first_desc + 2900);
    $display("capacity, one stream: %0.3f cycles per release", interval);
    if (interval > 2.0)
      sb.fail($sformatf("capacity, one stream: %0.3f cycles per release", interval));
    wait_cycles(20);
    if (running[1]) sb.fail("stream 1 running after its repeat count");

    clear_cfg();
    for (int s = 0; s < 64; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].mode = MODE_RATE;
      shadow_cfg[s].period = 64;
      shadow_cfg[s].repeat_count = 100;
    end
    do_commit();
    wait_refresh();
    first_desc = desc_cycles.size();
    send_cmd(SCMD_START, 1, 0, 0);
    wait_idle(40000);
    interval = release_interval(first_desc + 200, first_desc + 6200);
    $display("capacity, 64 streams: %0.3f cycles per release", interval);
    if (interval > 2.0)
      sb.fail($sformatf("capacity, 64 streams: %0.3f cycles per release", interval));
    stop_all();
  endtask

  // Stream 9 every 40 bytes, faster than the generator loop, and stream 3
  // every 72 bytes keyed between its frames.
  task automatic test_fast_rate();
    clear_cfg();
    shadow_cfg[9].enable = 1;
    shadow_cfg[9].mode = MODE_RATE;
    shadow_cfg[9].period = 40;
    shadow_cfg[9].rem = 1;
    shadow_cfg[9].den = 3;
    shadow_cfg[9].repeat_count = 400;
    shadow_cfg[3].enable = 1;
    shadow_cfg[3].len_a = 64;
    shadow_cfg[3].gap = 0;
    shadow_cfg[3].repeat_count = 220;
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 1, 0, stime + 40000);
    wait_idle(20000);
    $display("fast rate stream: %0d frames, %0d clamped", sb.frames, sb.clamps);
  endtask

  // Every stream runs, the port is loaded to about a third, and each commit
  // must regenerate every stream while leaving the builder its lead.
  task automatic test_commit256();
    clear_cfg();
    for (int s = 0; s < STREAMS; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].mode = MODE_RATE;
      shadow_cfg[s].period = 24000 + $urandom_range(1000);
      shadow_cfg[s].den = 7;
      shadow_cfg[s].rem = $urandom_range(6);
      shadow_cfg[s].first_seq = $urandom;
    end
    do_commit();
    wait_refresh();
    for (int s = 0; s < STREAMS; s++) begin
      send_cmd(SCMD_START, 0, s, stime + START_LEAD + $urandom_range(25000));
    end
    wait_cycles(3000);
    for (int round = 0; round < 4; round++) begin
      grant_one_in_four = (round >= 2);
      for (int s = 0; s < STREAMS; s++) begin
        shadow_cfg[s].period = 23000 + $urandom_range(3000);
        if (((s + round) % 3) == 0) begin
          shadow_cfg[s].mode  = MODE_FIXED_GAP;
          shadow_cfg[s].len_a = 64 + $urandom_range(1000);
          shadow_cfg[s].gap   = 22000;
        end else begin
          shadow_cfg[s].mode = MODE_RATE;
        end
      end
      sb.check_margin = 1;
      sb.min_margin   = 64'hFFFF_FFFF;
      do_commit();
      wait_cycles(3000);
      sb.check_margin = 0;
      $display("commit with 256 streams, grant %s: least lead at release %0d bytes",
               grant_one_in_four ? "three in four" : "every cycle", sb.min_margin);
      if (sb.min_margin < BUILD_LEAD) begin
        sb.fail($sformatf(
                "commit with 256 streams: lead %0d below %0d bytes", sb.min_margin, BUILD_LEAD));
      end
    end
    grant_one_in_four = 0;
    stop_all();
  endtask

  // Stop and restart single streams under traffic, then restart every stream
  // while its old frames lie far ahead.
  task automatic test_restart();
    clear_cfg();
    for (int s = 0; s < STREAMS; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].mode = ((s % 2) == 0) ? MODE_RATE : MODE_FIXED_GAP;
      shadow_cfg[s].period = 30000 + $urandom_range(1000);
      shadow_cfg[s].len_a = 64 + $urandom_range(1400);
      shadow_cfg[s].gap = 25000 + $urandom_range(4000);
      shadow_cfg[s].first_seq = $urandom;
    end
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(2000);
    for (int s = 0; s < STREAMS; s += 17) begin
      send_cmd(SCMD_STOP, 0, s, 0);
      send_cmd(SCMD_START, 0, s, 0);
    end
    wait_cycles(2000);
    send_cmd(SCMD_START, 1, 0, stime + 64'd4_000_000_000);
    wait_cycles(600);
    frames_before   = sb.frames;
    sb.check_margin = 1;
    sb.min_margin   = 64'hFFFF_FFFF;
    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(1400);
    sb.check_margin = 0;
    $display("restart of 256 streams with keys far ahead: %0d frames, least lead %0d bytes",
             sb.frames - frames_before, sb.min_margin);
    for (int s = 0; s < STREAMS; s++) begin
      if (sb.streams[s].restart_pending) sb.fail($sformatf("restart: stream %0d sent nothing", s));
    end
    if (sb.min_margin == 0) sb.fail("restart: a first frame left at or after its key");
    stop_all();
  endtask

  // Random configurations on 24 streams with random commands, commits,
  // backpressure and grant gaps.
  task automatic test_random();
    for (int round = 0; round < 6; round++) begin
      ready_percent = 50 + $urandom_range(50);
      grant_percent = 60 + $urandom_range(40);
      clear_cfg();
      for (int index = 0; index < 24; index++) begin
        shadow_cfg[(round*37+index*11)%STREAMS] = random_cfg();
      end
      do_commit();
      wait_refresh();
      send_cmd(SCMD_START, 1, 0, stime + $urandom_range(30000));
      wait_cycles(300);
      for (int step = 0; step < 60; step++) begin
        int unsigned choice;
        int unsigned stream;
        wait_cycles($urandom_range(300));
        choice = $urandom_range(99);
        stream = (round * 37 + $urandom_range(23) * 11) % STREAMS;
        if (choice < 30) begin
          send_cmd(SCMD_STOP, 0, stream, 0);
        end else if (choice < 70) begin
          send_cmd(SCMD_START, 0, stream, ($urandom_range(1) != 0) ? stime + $urandom_range(40000
                   ) : 0);
        end else if (choice < 85) begin
          shadow_cfg[stream] = random_cfg();
          shadow_cfg[stream].enable = 1;
          do_commit();
        end else if (choice < 90) begin
          // second commit inside the regeneration of the first
          do_commit();
          do_commit();
        end else begin
          ready_percent = ($urandom_range(3) == 0) ? 5 : 50 + $urandom_range(50);
        end
      end
      ready_percent = 100;
      wait_cycles(3000);
      $display("random round %0d: %0d frames, %0d clamps, errors %0d", round, sb.frames, sb.clamps,
               sb.errors);
      stop_all();
    end
    grant_percent = 100;
  endtask

  // Transmit-path reset and whole-block reset in mid-traffic, each followed by
  // a command in the first cycle after the reset.
  task automatic test_reset();
    clear_cfg();
    for (int s = 0; s < 8; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].len_a = 64 + 100 * s;
      shadow_cfg[s].gap = 300;
    end
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(1500);
    apply_reset(0, 7);
    hold_reset = 0;
    cmd_next = '0;
    cmd_next.op = SCMD_START;
    cmd_next.stream = 2;
    cmd_request = 1;
    tick();
    if (running != '0) sb.fail("streams running right after a transmit reset");
    wait_refresh();
    wait_cycles(1500);
    if (running != 256'd4) sb.fail("after a transmit reset only stream 2 should run");
    stop_all();

    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(1200);
    apply_reset(1, 5);
    hold_reset = 0;
    cmd_next = '0;
    cmd_next.op = SCMD_START;
    cmd_next.all = 1;
    cmd_request = 1;
    tick();
    wait_refresh();
    wait_cycles(1500);
    if (running[7:0] != 8'hFF) sb.fail("after a reset every enabled stream should run");
    stop_all();

    // A start in the last cycle of a transmit reset must be dropped. It is
    // driven straight onto the port, so the model expects no frame from it.
    apply_reset(0, 7);
    cmd = '0;
    cmd.valid = 1'b1;
    cmd.op = SCMD_START;
    hold_reset = 0;
    tick();
    wait_refresh();
    wait_cycles(500);
    if (running != '0) sb.fail("a start in the last reset cycle was taken");

    // Transmit reset at every distance from a release, with the released
    // frame and the next one in the generator. No frame may follow the reset.
    for (int offset = 0; offset < 8; offset++) begin
      send_cmd(SCMD_START, 0, 0, 0);
      while (!u_dut.pop) tick();
      wait_cycles(offset);
      apply_reset(0, 2);
      hold_reset = 0;
      tick();
      wait_refresh();
      wait_cycles(100);
      if (running != '0)
        sb.fail($sformatf("reset %0d cycles after a release: streams run", offset));
    end
  endtask


  // Commands and commits at every phase of the generator loop, with two
  // streams that release about every three cycles, so that frames of the
  // stream acted on are in the pick, generate and insert stages.
  task automatic test_pipeline_kill();
    clear_cfg();
    for (int s = 5; s < 7; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].mode = MODE_RATE;
      shadow_cfg[s].period = 200;
      shadow_cfg[s].first_seq = 32'hFFFF_FF00 * s;
    end
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(1000);
    frames_before = sb.frames;
    for (int offset = 0; offset < 12; offset++) begin
      wait_cycles(offset);
      send_cmd(SCMD_START, 0, 5, 0);
      wait_cycles(offset);
      send_cmd(SCMD_STOP, 0, 6, 0);
      wait_cycles(offset);
      send_cmd(SCMD_START, 0, 6, 0);
      wait_cycles(900 + offset);
      shadow_cfg[5].len_a  = 64 + 8 * offset;
      shadow_cfg[6].period = 180 + offset;
      // commit at a set distance from a release
      while (!u_dut.pop) tick();
      wait_cycles(offset % 4);
      do_commit();
      wait_cycles(offset);
      send_cmd(SCMD_STOP, 0, 5, 0);
      send_cmd(SCMD_START, 0, 5, 0);
      wait_cycles(900);
    end
    $display("commands in the generator loop: %0d frames", sb.frames - frames_before);
    if (sb.frames - frames_before < 12 * 500)
      sb.fail("commands in the generator loop: too few frames");
    stop_all();
  endtask

  // Schedule time wraps at 2^48 while streams run, and host start keys lie on
  // either side of the wrap.
  task automatic test_wrap();
    longint unsigned wrap_cycle;
    clear_cfg();
    shadow_cfg[0].enable = 1;
    shadow_cfg[0].len_a = 64;
    shadow_cfg[0].gap = 12;
    shadow_cfg[7].enable = 1;
    shadow_cfg[7].mode = MODE_RATE;
    shadow_cfg[7].period = 3000;
    shadow_cfg[7].rem = 1;
    shadow_cfg[7].den = 3;
    shadow_cfg[200].enable = 1;
    shadow_cfg[200].len_mode = LEN_STEPPED;
    shadow_cfg[200].len_a = 64;
    shadow_cfg[200].len_b = 1518;
    shadow_cfg[200].len_step = 100;
    shadow_cfg[200].gap = 500;
    do_commit();
    wait_refresh();
    // Every stream is idle, so the schedule time may jump. The wrap comes
    // 3,000 cycles later. Start key 84 then lies past the lead and is taken as
    // it is, and a key just behind the schedule time gets the lead.
    wrap_cycle  = (64'd1 << STIME_W) / WORD_BYTES;
    stime_count = wrap_cycle - 3000;
    wait_cycles(4);
    frames_before   = sb.frames;
    sb.check_margin = 1;
    sb.min_margin   = 64'hFFFF_FFFF;
    send_cmd(SCMD_START, 0, 0, wrap_start_key);
    send_cmd(SCMD_START, 0, 7, (stime + 64'd120_000) & KEY_MASK);
    send_cmd(SCMD_START, 0, 200, (stime - 1000) & KEY_MASK);
    wait_cycles(9000);
    sb.check_margin = 0;
    $display("schedule time wrap: %0d frames, least lead %0d bytes, clamps %0d, time now %0d",
             sb.frames - frames_before, sb.min_margin, sb.clamps, stime);
    if (stime_count < wrap_cycle + 3000) sb.fail("schedule time wrap: the wrap was not reached");
    if (sb.streams[7].restart_pending) sb.fail("schedule time wrap: stream 7 never started");
    if (sb.frames - frames_before < 2500) sb.fail("schedule time wrap: too few frames");
    if (sb.min_margin + 8 * WORD_BYTES < LOOKAHEAD)
      sb.fail("schedule time wrap: release fell behind");
    stop_all();
  endtask

  // Streams of 64-byte frames at a 12-byte gap that share the port at line
  // rate, started at their share of the 84-byte grid plus whole columns. Even
  // rounds interleave rate streams frame by frame, odd rounds let burst
  // streams take turns at line rate, so that releases of several streams find
  // a free slot at once. Every frame must leave within eight words of
  // entering the window.
  task automatic test_shared_line_rate();
    localparam int BURST = 12;
    int unsigned     counts   [4] = '{2, 3, 4, 6};
    int unsigned     stream_of[6] = '{0, 5, 77, 128, 200, 255};
    int unsigned     count;
    int unsigned     stream;
    bit              bursts;
    longint unsigned base;
    longint unsigned spacing;
    longint unsigned offset;
    for (int round = 0; round < 16; round++) begin
      count  = counts[(round/2)%4];
      bursts = (round % 2) == 1;
      clear_cfg();
      for (int i = 0; i < count; i++) begin
        stream = stream_of[i];
        shadow_cfg[stream].enable = 1;
        shadow_cfg[stream].len_a = 64;
        if (bursts) begin
          shadow_cfg[stream].mode = MODE_BURST;
          shadow_cfg[stream].burst_len = BURST;
          shadow_cfg[stream].gap = 12;
          shadow_cfg[stream].burst_gap = 12 + 84 * BURST * (count - 1);
        end else begin
          shadow_cfg[stream].mode   = MODE_RATE;
          shadow_cfg[stream].period = 84 * count;
        end
      end
      do_commit();
      wait_refresh();
      frames_before   = sb.frames;
      first_desc      = desc_cycles.size();
      sb.check_margin = 1;
      sb.min_margin   = 64'hFFFF_FFFF;
      base            = (stime + START_LEAD + 64'd8192) & ~64'd31;
      spacing         = bursts ? 84 * BURST : 84;
      for (int i = 0; i < count; i++) begin
        offset = 8 * (((round / 8 + 1) * (i + 1)) % 4);
        send_cmd(SCMD_START, 0, stream_of[i], (base + spacing * i + offset) & KEY_MASK);
      end
      // until the last release that the interval is taken over
      for (
          int waited = 0;
          (waited < 1500 + 3000 * 84 / WORD_BYTES) && (desc_cycles.size() <= first_desc + 2500);
          waited++
      ) begin
        tick();
      end
      sb.check_margin = 0;
      interval = release_interval(first_desc + 500, first_desc + 2500);
      $display(
          "shared line rate, %0d %s streams: %0d frames, %0.3f cycles per release, least lead %0d bytes",
          count, bursts ? "burst" : "rate", sb.frames - frames_before, interval, sb.min_margin);
      if (sb.min_margin + 8 * WORD_BYTES < LOOKAHEAD) begin
        sb.fail($sformatf(
                "shared line rate, %0d %s streams: release fell behind",
                count,
                bursts ? "burst" : "rate"
                ));
      end
      if (interval > 2.7) begin
        sb.fail($sformatf(
                "shared line rate, %0d %s streams: %0.3f cycles per release",
                count,
                bursts ? "burst" : "rate",
                interval
                ));
      end
      if (sb.clamps != 0) sb.fail("shared line rate: clamped keys");
      stop_all();
    end
  endtask

  // Random lengths over a narrow and a full range, and weighted lengths from
  // the reset mix table and from a written one. The model checks every length,
  // and the narrow range must come out near uniform.
  task automatic test_lengths();
    longint unsigned prior [FRAME_MAX+1];
    longint unsigned count;
    clear_cfg();
    shadow_cfg[0].enable = 1;
    shadow_cfg[0].mode = MODE_RATE;
    shadow_cfg[0].period = 200;
    shadow_cfg[0].len_mode = LEN_RANDOM;
    shadow_cfg[0].len_a = 64;
    shadow_cfg[0].len_b = 67;
    shadow_cfg[0].len_seed = 32'h1234_5678;
    shadow_cfg[0].repeat_count = 4000;
    do_commit();
    wait_refresh();
    prior = sb.lengths;
    send_cmd(SCMD_START, 0, 0, 0);
    wait_idle(40000);
    for (int len = 64; len <= 67; len++) begin
      count = sb.lengths[len] - prior[len];
      $display("random length %0d: %0d of 4000", len, count);
      if ((count < 850) || (count > 1150))
        sb.fail($sformatf("random length %0d drawn %0d times", len, count));
    end

    clear_cfg();
    for (int s = 20; s < 26; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].mode = MODE_FIXED_GAP;
      shadow_cfg[s].gap = 2000;
      shadow_cfg[s].len_seed = $urandom;
      shadow_cfg[s].repeat_count = 1000;
    end
    shadow_cfg[20].len_mode = LEN_RANDOM;
    shadow_cfg[20].len_a = 64;
    shadow_cfg[20].len_b = 9216;
    shadow_cfg[21].len_mode = LEN_RANDOM;
    shadow_cfg[21].len_a = 900;
    shadow_cfg[21].len_b = 100;
    shadow_cfg[22].len_mode = LEN_RANDOM;
    shadow_cfg[22].len_a = 20;
    shadow_cfg[22].len_b = 9999;
    shadow_cfg[22].len_seed = 0;
    shadow_cfg[23].len_mode = LEN_WEIGHTED;
    shadow_cfg[24].len_mode = LEN_WEIGHTED;
    shadow_cfg[25].len_mode = LEN_WEIGHTED;
    shadow_cfg[25].len_a = 333;
    do_commit();
    wait_refresh();
    prior = sb.lengths;
    send_cmd(SCMD_START, 1, 0, 0);
    wait_idle(400000);
    foreach (shadow_mix.len[i]) begin
      count = sb.lengths[shadow_mix.len[i]] - prior[shadow_mix.len[i]];
      $display("reset mix length %0d: %0d", shadow_mix.len[i], count);
      if (count < 250)
        sb.fail($sformatf("reset mix length %0d drawn %0d times", shadow_mix.len[i], count));
    end

    // a written table, a zero total and lengths outside the limits
    shadow_mix.len = '{10, 200, 300, 9999, 500, 600, 700, 1500};
    shadow_mix.weight = '{0, 3, 0, 1, 0, 0, 255, 4};
    for (int s = 20; s < 26; s++) shadow_cfg[s].len_seed = $urandom;
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(3000);
    // changes to the table apply at a commit in mid-traffic
    shadow_mix.weight = '{1, 0, 0, 0, 0, 0, 0, 0};
    do_commit();
    wait_cycles(3000);
    shadow_mix.weight = '{0, 0, 0, 0, 0, 0, 0, 0};
    do_commit();
    wait_idle(400000);
    $display("lengths: %0d frames, errors %0d", sb.frames, sb.errors);
    shadow_mix = reset_mix();
    do_commit();
    stop_all();
  endtask

  function automatic bit stream_busy(int unsigned stream);
    return running[stream] || sb.streams[stream].running || sb.streams[stream].restart_pending;
  endfunction

  // Bursts of three, of one (BURST_LEN 0) and of five with random lengths,
  // with REPEAT counting bursts and a commit that shortens a running burst.
  task automatic test_burst();
    clear_cfg();
    shadow_cfg[10].enable = 1;
    shadow_cfg[10].mode = MODE_BURST;
    shadow_cfg[10].burst_len = 3;
    shadow_cfg[10].gap = 100;
    shadow_cfg[10].burst_gap = 5000;
    shadow_cfg[10].repeat_count = 4;
    shadow_cfg[11].enable = 1;
    shadow_cfg[11].mode = MODE_BURST;
    shadow_cfg[11].burst_len = 0;
    shadow_cfg[11].gap = 12;
    shadow_cfg[11].burst_gap = 300;
    shadow_cfg[11].repeat_count = 50;
    shadow_cfg[12].enable = 1;
    shadow_cfg[12].mode = MODE_BURST;
    shadow_cfg[12].burst_len = 5;
    shadow_cfg[12].gap = 0;
    shadow_cfg[12].burst_gap = 20000;
    shadow_cfg[12].len_mode = LEN_RANDOM;
    shadow_cfg[12].len_a = 64;
    shadow_cfg[12].len_b = 1518;
    shadow_cfg[12].len_seed = 32'hBEEF;
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 1, 0, 0);
    // until streams 10 and 11 end their repeat counts
    for (int waited = 0; (waited < 5000) && (stream_busy(10) || stream_busy(11)); waited++) tick();
    if (running[10]) sb.fail("burst: stream 10 still running after four bursts");
    if (sb.streams[10].released != 12)
      sb.fail($sformatf("burst: stream 10 sent %0d frames, expected 12", sb.streams[10].released));
    if (sb.streams[11].released != 50)
      sb.fail($sformatf("burst: stream 11 sent %0d frames, expected 50", sb.streams[11].released));
    for (int round = 0; round < 6; round++) begin
      shadow_cfg[12].burst_len = 1 + $urandom_range(6);
      shadow_cfg[12].burst_gap = 1000 + $urandom_range(20000);
      shadow_cfg[12].gap = $urandom_range(300);
      wait_cycles($urandom_range(2000));
      do_commit();
    end
    // a burst stream that stops after a given number of bursts in mid-burst commits
    shadow_cfg[12].repeat_count = sb.streams[12].bursts + 3;
    do_commit();
    wait_idle(40000);
    $display("burst: stream 12 sent %0d frames in %0d bursts", sb.streams[12].released,
             sb.streams[12].bursts);
    stop_all();
  endtask

  // Timed start and stop in time of day. The model keys frame 0 at the first
  // column at or after the start time and rejects any frame keyed at or after
  // the stop time.
  function automatic tod_t tod_after(longint unsigned ns, longint unsigned frac);
    return tod_of(tod_units + (ns << 32) + frac);
  endfunction

  task automatic check_first_keys(int unsigned first, int unsigned last, string what);
    for (int s = first; s <= last; s++) begin
      if (!sb.streams[s].any || sb.streams[s].restart_pending)
        sb.fail($sformatf("%s: stream %0d sent nothing", what, s));
    end
  endtask

  task automatic test_timed();
    longint unsigned frames_at;
    clear_cfg();
    // start times at every column phase and with fractions, several modes
    for (int s = 30; s < 38; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].mode = (s % 3 == 0) ? MODE_RATE : ((s % 3 == 1) ? MODE_BURST : MODE_FIXED_GAP);
      shadow_cfg[s].period = 700;
      shadow_cfg[s].burst_len = 3;
      shadow_cfg[s].burst_gap = 900;
      shadow_cfg[s].gap = 40;
      shadow_cfg[s].len_a = 64 + 13 * s;
      shadow_cfg[s].repeat_count = 40;
      shadow_cfg[s].start_at = 1;
      shadow_cfg[s].start_time = tod_after(20000 + 80 * s, (s - 30) * 64'h2000_0000);
    end
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(100);
    if (running[37:30] != 8'hFF) sb.fail("timed start: parked streams do not show running");
    wait_idle(20000);
    check_first_keys(30, 37, "timed start");

    // 256 streams with one start time, the same key for all and stream order
    clear_cfg();
    for (int s = 0; s < STREAMS; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].len_a = 64;
      shadow_cfg[s].gap = 20000;
      shadow_cfg[s].repeat_count = 3;
      shadow_cfg[s].start_at = 1;
      shadow_cfg[s].start_time = tod_after(20000, 64'h8000_0000);
    end
    do_commit();
    wait_refresh();
    sb.check_margin = 1;
    sb.min_margin   = 64'hFFFF_FFFF;
    send_cmd(SCMD_START, 1, 0, 0);
    wait_idle(60000);
    sb.check_margin = 0;
    check_first_keys(0, STREAMS - 1, "timed start of 256 streams");
    $display("timed start of 256 streams: least lead at release %0d bytes", sb.min_margin);
    if (sb.min_margin < BUILD_LEAD) sb.fail("timed start of 256 streams: released too late");

    // Start times at many column phases with the port clock 90 ppm slow. The
    // first estimate is then one column late for some streams, and the step
    // back from column 0 of a word crosses into the word before.
    increment = 40'h2_8F6B_426E;
    clear_cfg();
    for (int s = 0; s < 64; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].len_a = 64;
      shadow_cfg[s].gap = 20000;
      shadow_cfg[s].repeat_count = 1;
      shadow_cfg[s].start_at = 1;
      shadow_cfg[s].start_time = tod_after(12000, s * 64'h5EB8_51EB);
    end
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 1, 0, 0);
    wait_idle(60000);
    check_first_keys(0, 63, "timed start with a slow port clock");
    increment = {INC_NS_DEFAULT, INC_FRAC_DEFAULT};

    // a stop command on a parked stream: it sends nothing and a later
    // immediate start runs as usual
    clear_cfg();
    shadow_cfg[60].enable = 1;
    shadow_cfg[60].len_a = 200;
    shadow_cfg[60].gap = 1000;
    shadow_cfg[60].repeat_count = 5;
    shadow_cfg[60].start_at = 1;
    shadow_cfg[60].start_time = tod_after(60000, 0);
    do_commit();
    wait_refresh();
    frames_at = sb.frames;
    send_cmd(SCMD_START, 0, 60, 0);
    wait_cycles(2000);
    if (!running[60]) sb.fail("timed start: parked stream 60 not running");
    send_cmd(SCMD_STOP, 0, 60, 0);
    // Frame 0 would be released within the lookahead of its start time, so
    // we wait until 1,000 cycles after that time.
    while (tod_units < units_of(shadow_cfg[60].start_time) + 1000 * increment) tick();
    if (running[60] || (sb.frames != frames_at))
      sb.fail("timed start: a stopped parked stream sent frames");
    sb.streams[60].stop_pending = 0;
    shadow_cfg[60].start_at = 0;
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 0, 60, 0);
    wait_idle(20000);
    if (sb.frames != frames_at + 5) sb.fail("timed start: stream 60 did not run after the stop");

    // stop times, one of them already passed, with the port clock 20 ppm fast
    increment = 40'h2_8F58_CDF7;
    clear_cfg();
    for (int s = 50; s < 54; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].len_a = 100;
      shadow_cfg[s].gap = 300 + s;
      shadow_cfg[s].stop_at = 1;
      shadow_cfg[s].stop_time = tod_after(25000 + 1000 * (s - 50), 0);
    end
    shadow_cfg[53].start_at   = 1;
    shadow_cfg[53].start_time = tod_after(18000, 64'h1234_5678);
    do_commit();
    wait_refresh();
    frames_at = sb.frames;
    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(12000);
    if (running[53:50] != 4'h0) sb.fail("timed stop: streams still running past their stop times");
    for (int s = 50; s < 54; s++) begin
      // every frame keyed before the stop was sent
      if (key_earlier(sb.streams[s].key, sb.streams[s].time_stop_key))
        sb.fail($sformatf(
                "timed stop: stream %0d stopped before key %0d, stop key %0d",
                s,
                sb.streams[s].key,
                sb.streams[s].time_stop_key
                ));
      sb.streams[s].running = 0;
    end
    $display("timed stop: %0d frames", sb.frames - frames_at);
    increment = {INC_NS_DEFAULT, INC_FRAC_DEFAULT};
    stop_all();
  endtask


  // ABSOLUTE-TIME MODE
  // Keys are counted in 2^-32 ns in 64 bits, so the tests stay below 4.29 s.
  // A stream's first key after a start, a SET or a STEP is taken from its
  // first frame, which must lie on the key grid inside the skip limits of
  // that load.
  bit abs_known[STREAMS];  // the skip of the last load is settled
  longint unsigned abs_start[STREAMS];
  longint unsigned abs_period[STREAMS];
  longint unsigned abs_next[STREAMS];  // key of the next index
  longint unsigned abs_low[STREAMS];  // skip limits of the load
  longint unsigned abs_high[STREAMS];
  longint unsigned abs_near_low[STREAMS];  // limits below which the first key starts a skip
  longint unsigned abs_near_high[STREAMS];
  longint unsigned abs_sent[STREAMS];
  longint unsigned abs_last[STREAMS];  // key of the last frame sent
  longint unsigned abs_skips[STREAMS];
  bit abs_commit_wait[STREAMS];  // a commit changes the period from the next bank on
  longint unsigned abs_commit_period[STREAMS];
  bit abs_commit_bank;
  longint unsigned abs_commit_units;
  longint unsigned abs_frames;
  longint unsigned abs_late;
  longint unsigned abs_error_max;  // largest distance of a key from its column less 8, bytes

  localparam longint unsigned START_SKIP_UNITS = 64'd2400 << 32;
  localparam longint unsigned RELOAD_SKIP_UNITS = 64'd1000 << 32;
  // Every load is resolved within 512 + 17 * (2b + 24) cycles, and counts
  // here have at most 64 bits.
  localparam longint unsigned START_SKIP_CYCLES = 512 + 17 * (2 * 64 + 24);

  function automatic longint unsigned ns_units(longint unsigned ns);
    return ns << 32;
  endfunction

  function automatic void abs_on_desc(tx_desc_t d);
    int unsigned     s;
    longint unsigned key;
    longint unsigned column;
    longint unsigned expected;
    longint unsigned index;
    s   = d.stream;
    key = units_of(d.tod_key);
    if (!d.tod_gate) sb.fail($sformatf("absolute: stream %0d frame not gated", s));
    // The first frame of the new bank follows the last key at the new period,
    // with the skip rule of a reload.
    if (abs_commit_wait[s] && (d.bank == abs_commit_bank)) begin
      abs_commit_wait[s] = 0;
      abs_next[s] = abs_next[s] - abs_period[s] + abs_commit_period[s];
      abs_period[s] = abs_commit_period[s];
      abs_known[s] = 0;
      abs_low[s] = abs_commit_units + START_SKIP_UNITS;
      abs_high[s] = abs_commit_units + START_SKIP_UNITS + (START_SKIP_CYCLES + 2) * increment;
      abs_near_low[s] = abs_commit_units + RELOAD_SKIP_UNITS;
      abs_near_high[s] = abs_commit_units + RELOAD_SKIP_UNITS + (START_SKIP_CYCLES + 2) * increment;
    end
    if (!abs_known[s]) begin
      index = (key - abs_next[s]) / abs_period[s];
      if ((key < abs_next[s]) || ((key - abs_next[s]) % abs_period[s] != 0)) begin
        sb.fail($sformatf("absolute: stream %0d first key %0d off the grid", s, key));
      end else if ((index == 0) ? (key < abs_near_low[s]) : ((key < abs_low[s]) ||
                   (key - abs_period[s] >= abs_high[s]) || (abs_next[s] >= abs_near_high[s]))) begin
        sb.fail($sformatf(
                "absolute: stream %0d first key index %0d outside the skip limits", s, index));
      end
      abs_known[s] = 1;
      abs_skips[s] += index;
      abs_next[s] = key;
    end
    if (key != abs_next[s]) begin
      sb.fail($sformatf(
              "absolute: stream %0d frame %0d key %0d expected %0d (%0d periods)",
              s,
              abs_sent[s],
              key,
              abs_next[s],
              (longint'(key) - longint'(abs_next[s])) / longint'(abs_period[s])
              ));
    end
    if ((abs_sent[s] != 0) && (key <= abs_last[s]))
      sb.fail($sformatf(
              "absolute: stream %0d frame %0d key %0d at or before the key %0d already sent",
              s,
              abs_sent[s],
              key,
              abs_last[s]
              ));
    if (d.seq != 32'(shadow_cfg[s].first_seq + abs_sent[s]))
      sb.fail($sformatf(
              "absolute: stream %0d seq %0d expected %0d",
              s,
              d.seq,
              32'(shadow_cfg[s].first_seq + abs_sent[s])
              ));
    if ((d.index != 32'(abs_sent[s])) || (d.first != (abs_sent[s] == 0)))
      sb.fail($sformatf(
              "absolute: stream %0d frame number %0d first %0d, expected %0d",
              s,
              d.index,
              d.first,
              abs_sent[s]
              ));
    if (d.len != 14'(clamp_len(shadow_cfg[s].len_a)))
      sb.fail($sformatf("absolute: stream %0d len %0d", s, d.len));
    if (shadow_cfg[s].stop_at && (key >= units_of(shadow_cfg[s].stop_time)))
      sb.fail($sformatf("absolute: stream %0d key %0d at or after its stop time", s, key));

    // The schedule-time key is one column before the key's column, or later
    // when the frame was placed behind frames already released. A key that
    // has passed by now was placed on a column that has passed too.
    column   = column_key(stime, tod_units, key, increment);
    expected = (column - 8) & KEY_MASK;
    if (d.key != STIME_W'(expected)) begin
      if (key_earlier(
              expected, d.key
          ) && !key_earlier(
              (stime + LOOKAHEAD + 96) & KEY_MASK, d.key
          )) begin
        abs_late++;
      end else if ((key <= tod_units) && key_earlier(d.key, stime)) begin
        abs_late++;
      end else begin
        sb.fail($sformatf(
                "absolute: stream %0d frame %0d schedule key %0d expected %0d",
                s,
                abs_sent[s],
                d.key,
                expected
                ));
      end
    end
    if (any_key_valid && key_earlier(d.key, any_key))
      sb.fail($sformatf("absolute: stream %0d key %0d released after key %0d", s, d.key, any_key));
    abs_next[s] = key + abs_period[s];
    abs_last[s] = key;
    abs_sent[s]++;
    abs_frames++;
  endfunction

  function automatic void check_gate(tx_desc_t d);
    bit expect_gate;
    expect_gate = d.first && sb.streams[d.stream].cfg.start_at;
    if (d.first != (d.index == 0))
      sb.fail($sformatf("stream %0d frame %0d first flag %0d", d.stream, d.index, d.first));
    if (d.tod_gate != expect_gate)
      sb.fail(
          $sformatf(
          "stream %0d frame %0d gate %0d expected %0d", d.stream, d.index, d.tod_gate, expect_gate
          ));
    if (d.tod_gate && (d.tod_key != sb.streams[d.stream].cfg.start_time))
      sb.fail($sformatf(
              "stream %0d frame 0 gated on %0d, start time %0d",
              d.stream,
              units_of(
                  d.tod_key
              ),
              units_of(
                  sb.streams[d.stream].cfg.start_time
              )
              ));
  endfunction

  function automatic void abs_setup(int unsigned s, int unsigned len, longint unsigned start,
                                    longint unsigned period);
    shadow_cfg[s] = idle_cfg();
    shadow_cfg[s].enable = 1;
    shadow_cfg[s].mode = MODE_ABSOLUTE;
    shadow_cfg[s].len_a = len;
    shadow_cfg[s].first_seq = 32'h1000 * s;
    shadow_cfg[s].start_time = tod_of(start);
    shadow_cfg[s].abs_period = tod_of(period);
  endfunction

  // The model's side of a start: the skip limits span the cycles in which the
  // scheduler may load START.
  function automatic void abs_started(int unsigned s);
    abs_on[s]        = 1;
    abs_known[s]     = 0;
    abs_start[s]     = units_of(shadow_cfg[s].start_time);
    abs_period[s]    = units_of(shadow_cfg[s].abs_period);
    abs_low[s]       = tod_units + START_SKIP_UNITS;
    abs_high[s]      = tod_units + START_SKIP_UNITS + START_SKIP_CYCLES * increment;
    abs_near_low[s]  = abs_low[s];
    abs_near_high[s] = abs_high[s];
    abs_next[s]      = abs_start[s];
    abs_sent[s]      = 0;
    abs_skips[s]     = 0;
  endfunction

  task automatic abs_start_cmd(int unsigned s);
    abs_started(s);
    send_cmd(SCMD_START, 0, s, 0);
  endtask

  task automatic check_skip_count(int unsigned s, string what);
    skip_sel = TX_SID_W'(s);
    wait_cycles(8);
    if (skip_count != 32'(abs_skips[s]))
      sb.fail($sformatf(
              "%s: stream %0d skip count %0d expected %0d", what, s, skip_count, 32'(abs_skips[s])
              ));
  endtask

  // A SET or STEP by the given amount (modulo 2^64 units). Frames already
  // released launch first, and a stream whose next key at its reload is
  // earlier than the time plus 1,000 ns skips the indices keyed before the
  // time plus 2,400 ns.
  task automatic tod_step(longint unsigned step, string what);
    longint unsigned asked;
    longint unsigned now;
    asked = cycle;
    jump_step = step;
    jump_wait = 1'b1;
    while (jump_wait) tick();
    if (jump_go_cycle - asked > 2600)
      sb.fail($sformatf("%s: SET or STEP waited %0d cycles", what, jump_go_cycle - asked));
    $display("%s: waited %0d cycles", what, jump_go_cycle - asked);
    now = tod_units;
    for (int s = 0; s < STREAMS; s++) begin
      if (abs_on[s] && running[s]) begin
        abs_known[s] = 0;
        abs_low[s] = now + START_SKIP_UNITS;
        abs_high[s] = now + START_SKIP_UNITS + START_SKIP_CYCLES * increment;
        abs_near_low[s] = now + RELOAD_SKIP_UNITS;
        abs_near_high[s] = now + RELOAD_SKIP_UNITS + START_SKIP_CYCLES * increment;
      end
    end
  endtask

  task automatic test_absolute();
    longint unsigned base;
    longint unsigned frames_at;
    clear_cfg();
    stop_all();
    abs_frames = 0;
    abs_late   = 0;

    // Start near a seconds boundary, so that keys carry into the seconds.
    tod_units  = ns_units(2_999_960_000);
    wait_cycles(10);

    // Keys at every column phase, a fraction that wraps, a period just over
    // one frame, a fast stream and a stop time, beside two fixed-gap streams.
    base = tod_units + ns_units(9_000);
    abs_setup(100, 1518, base, ns_units(1000) | 64'h9E37_79B9);
    abs_setup(101, 64, base + 3, ns_units(2999) | 64'd1);
    abs_setup(102, 200, base + ns_units(7), ns_units(1000) | 64'h28F5_C28F);  // 1000.16 ns
    abs_setup(103, 64, base + ns_units(100), ns_units(120));
    abs_setup(104, 300, base + ns_units(3), ns_units(1500));
    shadow_cfg[104].stop_at   = 1;
    shadow_cfg[104].stop_time = tod_of(base + ns_units(3 + 1500 * 10 + 700));
    for (int s = 5; s < 7; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].len_a = 64 + 100 * s;
      shadow_cfg[s].gap = 400 + 64 * s;
    end
    // Forty streams whose keys lie far ahead at first must not hold back the
    // fixed-gap frames while their keys are converted again and again.
    for (int s = 120; s < 160; s++) begin
      abs_setup(s, 64 + s, base + ns_units(12_000 + 250 * (s - 120)) + 64'(s) * 64'h0F0F_0F0F,
                ns_units(7_000 + 3 * s) | 64'h5555_5555);
      shadow_cfg[s].repeat_count = 3;
    end
    do_commit();
    wait_refresh();
    for (int s = 100; s < 105; s++) abs_start_cmd(s);
    send_cmd(SCMD_START, 0, 5, 0);
    send_cmd(SCMD_START, 0, 6, 0);
    for (int s = 120; s < 160; s++) abs_start_cmd(s);
    sb.check_margin = 1;
    sb.min_margin   = 64'hFFFF_FFFF;
    wait_cycles(20000);
    sb.check_margin = 0;
    $display("absolute: least lead of the fixed-gap frames at release %0d bytes", sb.min_margin);
    if (sb.min_margin < BUILD_LEAD) sb.fail("absolute: fixed-gap frames released too late");
    for (int s = 120; s < 160; s++) begin
      if (abs_sent[s] != 3)
        sb.fail($sformatf("absolute: stream %0d sent %0d of 3 frames", s, abs_sent[s]));
    end
    for (int s = 100; s < 105; s++) begin
      if (abs_sent[s] < 10)
        sb.fail($sformatf("absolute: stream %0d sent %0d frames", s, abs_sent[s]));
      check_skip_count(s, "absolute");
    end
    if (abs_sent[104] != 11)
      sb.fail($sformatf("absolute: stream 104 sent %0d frames before STOP", abs_sent[104]));
    if (running[104]) sb.fail("absolute: stream 104 runs past STOP");
    $display("absolute: %0d frames, %0d placed late", abs_frames, abs_late);

    // A START 1.5 s back skips about 10^7 indices.
    abs_setup(110, 128, tod_units - ns_units(1_500_000_000) + 64'h1234_5678, ns_units(149
              ) | 64'h9E37_79B9);
    do_commit();
    wait_refresh();
    abs_start_cmd(110);
    wait_cycles(3000);
    check_skip_count(110, "start skip");
    $display("start skip: %0d indices", abs_skips[110]);

    // A START 2.2 s back at 0.5 ns with STOP just passed counts every index
    // before the limit, more than 2^32, and sends nothing.
    abs_setup(112, 64, tod_units - ns_units(2_200_000_000), 64'h8000_0000);
    shadow_cfg[112].stop_at   = 1;
    shadow_cfg[112].stop_time = tod_of((tod_units - ns_units(1_000)) & ~64'hFFFF_FFFF);
    do_commit();
    wait_refresh();
    abs_start_cmd(112);
    abs_known[112] = 1;
    abs_skips[112] = 64'hFFFF_FFFF;
    wait_cycles(3000);
    check_skip_count(112, "saturated count");
    if (abs_sent[112] != 0)
      sb.fail($sformatf("saturated count: stream 112 sent %0d frames", abs_sent[112]));
    if (running[112]) sb.fail("saturated count: stream 112 runs past STOP");

    // A forward step of 1 ms skips every index in between, a backward step of
    // 20 us holds the next frames until their keys come round again while the
    // fixed-gap streams go on.
    tod_step(ns_units(1_000_000), "forward step");
    wait_cycles(6000);
    for (int s = 100; s < 104; s++) check_skip_count(s, "forward step");
    check_skip_count(110, "forward step");
    frames_at = sb.frames;
    tod_step(-ns_units(20_000), "backward step");
    wait_cycles(4000);
    if (sb.frames == frames_at) sb.fail("backward step: the fixed-gap streams stopped");
    wait_cycles(8000);
    for (int s = 100; s < 104; s++) check_skip_count(s, "backward step");

    // A period over one second, whose nanoseconds carry into the seconds:
    // the start skips three indices, and a forward step of about 1.1 s takes
    // the time of day just before the next key while the other streams skip
    // about a million indices each.
    abs_setup(111, 96, ns_units(500_000_000) | 64'd3, ns_units(1_200_000_000) | 64'h8000_0000);
    do_commit();
    wait_refresh();
    abs_start_cmd(111);
    abs_known[111] = 1;
    abs_skips[111] = 3;
    abs_next[111]  = abs_start[111] + 3 * abs_period[111];
    wait_cycles(2000);
    check_skip_count(111, "long period");
    tod_step(abs_next[111] - tod_units - ns_units(9_000), "step to the next second");
    wait_cycles(8000);
    if (abs_sent[111] != 1)
      sb.fail($sformatf("long period: stream 111 sent %0d frames", abs_sent[111]));
    for (int s = 100; s < 104; s++) check_skip_count(s, "step to the next second");
    check_skip_count(110, "step to the next second");
    check_skip_count(111, "step to the next second");

    // A transmit reset while a SET or STEP waits: the command applies in the
    // reset, and a start after it runs on the new time from its START.
    jump_step = ns_units(1_000_000);
    jump_wait = 1'b1;
    wait_cycles(3);
    apply_reset(0, 40);
    for (int s = 0; s < STREAMS; s++) abs_on[s] = 0;
    any_key_valid = 0;
    hold_reset = 0;
    tick();
    if (jump_wait) sb.fail("transmit reset: the waiting command did not apply");
    wait_refresh();
    for (int s = 0; s < STREAMS; s++) begin
      if (running[s]) sb.fail($sformatf("transmit reset: stream %0d runs", s));
    end
    abs_start_cmd(110);
    abs_start_cmd(101);
    wait_cycles(6000);
    for (int s = 100; s < 112; s++) begin
      if ((s == 101) || (s == 110)) begin
        if (abs_sent[s] < 2)
          sb.fail($sformatf("transmit reset: stream %0d sent %0d frames", s, abs_sent[s]));
        check_skip_count(s, "after a transmit reset");
      end
    end

    stop_all();
    for (int s = 0; s < STREAMS; s++) abs_on[s] = 0;
    $display("absolute: %0d frames in all, %0d placed late", abs_frames, abs_late);
  endtask


  // A start of 256 absolute-time streams by one command, with START about 1 s
  // back at 4 us, skips about 250,000 indices a stream (18 bits). Every
  // stream is resolved within the bound, so its first frame is keyed before
  // T(e + B) plus 2,400 ns plus one period.
  task automatic test_abs256();
    longint unsigned period;
    longint unsigned bound;
    longint unsigned limit;
    longint unsigned first_key;
    longint unsigned last_first;
    clear_cfg();
    stop_all();
    abs_late  = 0;
    tod_units = ns_units(2_000_000_000);
    wait_cycles(10);
    period = ns_units(4000);
    for (int s = 0; s < STREAMS; s++) begin
      abs_setup(s, 64, tod_units - ns_units(1_000_000_000) + ns_units(13 * s) + 64'(s), period);
    end
    do_commit();
    wait_refresh();
    for (int s = 0; s < STREAMS; s++) abs_started(s);
    bound = 512 + 17 * (2 * 18 + 24);
    limit = tod_units + (16 + bound) * increment + START_SKIP_UNITS + period;
    send_cmd(SCMD_START, 1, 0, 0);
    wait_cycles(bound + 4000);
    last_first = 0;
    for (int s = 0; s < STREAMS; s++) begin
      first_key = abs_start[s] + abs_skips[s] * abs_period[s];
      if (!abs_known[s] || (abs_sent[s] == 0)) begin
        sb.fail($sformatf("256 absolute-time starts: stream %0d sent nothing", s));
      end else if (first_key >= limit) begin
        sb.fail($sformatf(
                "256 absolute-time starts: stream %0d first key %0d ns after the bound",
                s,
                (first_key - limit) >> 32
                ));
      end
      if (first_key > last_first) last_first = first_key;
      check_skip_count(s, "256 absolute-time starts");
    end
    $display(
        "256 absolute-time starts: last first key %0d ns before the bound, %0d frames placed late",
        (limit - last_first) >> 32, abs_late);
    stop_all();
    for (int s = 0; s < STREAMS; s++) abs_on[s] = 0;
  endtask

  // Stream 0 sends 64-byte frames every 200 ns, or at line rate, beside 255
  // absolute-time streams. A STEP of +1 s and then a commit that halves the
  // absolute-time period reload all 255 streams, and every frame of stream 0
  // must still be released with the builder's lead while they are resolved.
  // At 4 us and then 2 us the port is not overbooked beside frames every
  // 200 ns. Beside line rate it is, and the periods are 10 us and 5 us. The
  // test runs from its own unit, since it is slow.
  task automatic reload_window(string what);
    sb.check_margin = 1;
    sb.min_margin   = 64'hFFFF_FFFF;
    wait_cycles(4700);
    sb.check_margin = 0;
    $display("%s: least lead of stream 0 at release %0d bytes", what, sb.min_margin);
    if (sb.min_margin < BUILD_LEAD)
      sb.fail($sformatf("%s: stream 0 released %0d bytes ahead of its key", what, sb.min_margin));
  endtask

  task automatic test_reload_other(longint unsigned period_ns, int unsigned gap);
    longint unsigned base;
    clear_cfg();
    stop_all();
    abs_late = 0;
    // The time of day only moves forward here, so that gated frames of an
    // earlier test still start.
    if (tod_units < ns_units(1_000_000_000)) tod_units = ns_units(1_000_000_000);
    wait_cycles(10);
    shadow_cfg[0].enable = 1;
    shadow_cfg[0].len_a = 64;
    shadow_cfg[0].gap = gap;
    base = tod_units + ns_units(10_000);
    for (int s = 1; s < STREAMS; s++) begin
      abs_setup(s, 64, base + ns_units((period_ns * s) / STREAMS) + 64'(s) * 64'h0123_4567,
                ns_units(period_ns));
    end
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 0, 0, 0);
    for (int s = 1; s < STREAMS; s++) abs_start_cmd(s);
    wait_cycles(8000);

    tod_step(ns_units(1_000_000_000), "reload after a step");
    reload_window("reload after a step");
    wait_cycles(2000);

    for (int s = 1; s < STREAMS; s++) begin
      shadow_cfg[s].abs_period = tod_of(ns_units(period_ns / 2));
      abs_commit_wait[s] = 1;
      abs_commit_period[s] = ns_units(period_ns / 2);
    end
    abs_commit_bank  = !gen_bank;
    abs_commit_units = tod_units;
    commit_request   = 1;
    tick();
    reload_window("reload after a commit");
    for (int s = 1; s < STREAMS; s++) begin
      if (abs_commit_wait[s])
        sb.fail($sformatf("reload after a commit: stream %0d sent nothing", s));
    end
    while (sb.pending_bank.size() != 0) tick();
    $display("reload of 255 streams: %0d absolute-time frames, %0d placed late", abs_frames,
             abs_late);
    stop_all();
    for (int s = 0; s < STREAMS; s++) abs_on[s] = 0;
  endtask

  // A commit that changes ABS_PERIOD of an absolute-time stream one cycle
  // before, in and one cycle after the issue of an operation for that stream.
  // The pick registers its choice, which starts the fetch and issue in the
  // next cycle. The pass after a commit reads the rows from the sweep's mark,
  // so each trial races a stream chosen while the mark is on its row. That
  // row is reloaded four cycles after the commit, a cycle before the result
  // of an operation issued with the commit. The commit is written straight
  // onto i_commit to place it.
  function automatic int pick_choice();
    int unsigned group;
    if (!u_dut.u_abs.u_pick.choose) return -1;
    group = int'(u_dut.u_abs.u_pick.choose_group);
    return int'(group * 16 + u_dut.u_abs.u_pick.group_member[group]);
  endfunction

  task automatic test_commit_issue();
    localparam int TRIALS = 90;
    localparam int SPACING = 8;  // rows between the streams set up
    longint unsigned periods   [      2];
    longint unsigned sent_at;
    int unsigned     delay;
    int unsigned     waited;
    int unsigned     aimed     [      3];
    int unsigned     hits;
    int unsigned     met;
    int              chosen;
    int              raced;
    int              reload_at;
    int              result_at;
    bit              issued;
    bit              pending;
    longint unsigned skips;
    bit              phase     [STREAMS];  // which of the two periods each stream has
    periods[0] = ns_units(600);
    periods[1] = ns_units(700) | 64'h4000_0000;
    clear_cfg();
    stop_all();
    abs_late = 0;
    abs_frames = 0;
    aimed = '{0, 0, 0};
    hits = 0;
    met = 0;
    if (tod_units < ns_units(1_000_000_000)) tod_units = ns_units(1_000_000_000);
    wait_cycles(10);
    for (int s = 0; s < STREAMS; s += SPACING) begin
      phase[s] = s[3];
      abs_setup(s, 64, tod_units + ns_units(10_000) + 64'(s) * ns_units(3), periods[phase[s]]);
    end
    do_commit();
    wait_refresh();
    for (int s = 0; s < STREAMS; s += SPACING) abs_start_cmd(s);
    for (int s = 0; s < STREAMS; s += SPACING) while (abs_sent[s] < 4) tick();

    for (int trial = 0; trial < TRIALS; trial++) begin
      delay = trial % 3;
      while (sb.pending_bank.size() != 0) tick();
      wait_cycles($urandom_range(40));

      // choice of a stream at the mark, then the commit 0, 1 or 2 cycles later
      raced  = -1;
      waited = 0;
      while ((raced < 0) && (waited < 20000)) begin
        chosen = pick_choice();
        if ((chosen >= 0) && (chosen % SPACING == 0)) begin
          repeat (delay) tick();
          waited += delay;
          if (commit_allowed() && (chosen == int'(u_dut.u_sweep.mark_r))) raced = chosen;
        end
        if (raced < 0) begin
          tick();
          waited++;
        end
      end
      if (raced < 0) begin
        sb.fail($sformatf("commit at an issue: no operation at the mark in trial %0d", trial));
        break;
      end
      issued = u_dut.u_abs.fetch && u_dut.u_abs.issue && (u_dut.u_abs.issue_stream == raced);
      if ((delay == 1) && issued) hits++;
      aimed[delay]++;
      phase[raced] = !phase[raced];
      shadow_cfg[raced].abs_period = tod_of(periods[phase[raced]]);
      for (int s = 0; s < STREAMS; s += SPACING) begin
        abs_commit_wait[s]   = 1;
        abs_commit_period[s] = periods[phase[s]];
      end
      abs_commit_bank  = !gen_bank;
      abs_commit_units = tod_units;
      write_commit();
      tick();

      // reload of the raced row against the result of the issued operation
      reload_at = -1;
      result_at = -1;
      for (int age = 1; age < 16; age++) begin
        if ((reload_at < 0) && u_dut.u_abs.i_regen && (u_dut.u_abs.i_regen_stream == raced))
          reload_at = age;
        if ((result_at < 0) && u_dut.u_abs.s4_valid && (u_dut.u_abs.s4_stream == raced))
          result_at = age;
        tick();
      end
      if (issued && (reload_at >= 0) && (result_at >= 0) && (reload_at < result_at)) met++;
      if (trace)
        $display("%0d: stream %0d reload %0d result %0d", cycle, raced, reload_at, result_at);

      // the reloaded keys and two more of the raced stream
      sent_at = abs_sent[raced];
      waited  = 0;
      pending = 1;
      while ((pending || (abs_sent[raced] < sent_at + 3)) && (waited < 20000)) begin
        tick();
        waited++;
        pending = 0;
        for (int s = 0; s < STREAMS; s += SPACING) pending |= abs_commit_wait[s];
      end
      for (int s = 0; s < STREAMS; s += SPACING) begin
        if (abs_commit_wait[s])
          sb.fail($sformatf("commit at an issue: stream %0d silent after trial %0d", s, trial));
      end
    end

    while (sb.pending_bank.size() != 0) tick();
    for (int s = 0; s < STREAMS; s += SPACING) check_skip_count(s, "commit at an issue");
    $display("commit at an issue: %0d, %0d and %0d commits early, on time and late", aimed[0],
             aimed[1], aimed[2]);
    $display("commit at an issue: %0d in the issue cycle, %0d with the reload before the result",
             hits, met);
    skips = 0;
    for (int s = 0; s < STREAMS; s += SPACING) skips += abs_skips[s];
    $display("commit at an issue: %0d frames, %0d skips, %0d placed late", abs_frames, skips,
             abs_late);
    if (met < TRIALS / 6)
      sb.fail($sformatf("commit at an issue: only %0d reloads met the operation", met));
    stop_all();
    for (int s = 0; s < STREAMS; s++) abs_on[s] = 0;
  endtask

  // A start written just before a commit acts as if before it: it looks at
  // ENABLE in the bank that was active, and the commit then applies to the
  // running stream.
  task automatic start_then_commit(int unsigned stream);
    while (sb.pending_bank.size() != 0) tick();
    cmd_next = '0;
    cmd_next.op = SCMD_START;
    cmd_next.stream = TX_SID_W'(stream);
    cmd_request = 1;
    tick();
    commit_request = 1;
    tick();
    while (sb.pending_bank.size() != 0) tick();
    wait_refresh();
  endtask

  task automatic test_order();
    clear_cfg();
    for (int s = 20; s < 22; s++) begin
      sb.streams[s].any = 0;
      shadow_cfg[s].len_a = 128;
      shadow_cfg[s].gap = 900;
      shadow_cfg[s].repeat_count = 6;
    end
    shadow_cfg[20].enable = 1;
    do_commit();
    wait_refresh();
    shadow_cfg[20].enable = 0;
    start_then_commit(20);
    shadow_cfg[21].enable = 1;
    start_then_commit(21);
    wait_idle(20000);
    if (!sb.streams[20].any) sb.fail("order: the start written before the commit did not act");
    if (sb.streams[21].any) sb.fail("order: a start of a stream not enabled when written acted");
    stop_all();
  endtask

  task automatic queue_cmd(stream_op_e op, bit all, int unsigned stream);
    cmd_next = '0;
    cmd_next.op = op;
    cmd_next.all = all;
    cmd_next.stream = TX_SID_W'(stream);
    cmd_request = 1;
    tick();
  endtask

  // A runner started with ENABLE set, which a commit then clears, so that it
  // runs on while a start of every stream leaves it as it is
  task automatic start_runner(int unsigned runner);
    do_commit();
    wait_refresh();
    send_cmd(SCMD_START, 0, runner, 0);
    wait_cycles(300);
    shadow_cfg[runner].enable = 0;
    do_commit();
    wait_refresh();
  endtask

  // A start written before a commit can still be queued when the sweep reads
  // its row from the new bank, because two starts of every stream ahead of it
  // walk the groups of 16 streams one per cycle. The walk is forced by a
  // running stream whose ENABLE is clear, and one stream of every group has
  // ENABLE set, so each walk takes 16 cycles. The commit sets ENABLE of the
  // raced stream, which must stay idle since its start read the old bank. The
  // raced stream is taken just past the sweep's mark, because the pass after
  // the commit reads the rows from there.
  task automatic test_order_race();
    localparam int RUNNER = 40;
    localparam int FILLER = 9;  // member of each group started by the walks
    int raced;
    clear_cfg();
    shadow_cfg[RUNNER].enable = 1;
    shadow_cfg[RUNNER].len_a = 128;
    shadow_cfg[RUNNER].gap = 900;
    for (int s = FILLER; s < STREAMS; s += 16) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].gap = 5000;
      shadow_cfg[s].repeat_count = 2;
    end
    start_runner(RUNNER);
    if (!running[RUNNER]) sb.fail("order race: a commit that cleared ENABLE stopped the stream");

    // writes spaced as on the register port
    raced = (int'(u_dut.u_sweep.mark_r) + 16) % STREAMS;
    while ((raced == RUNNER) || (raced % 16 == FILLER)) raced = (raced + 1) % STREAMS;
    shadow_cfg[raced].enable = 1;
    shadow_cfg[raced].len_a = 96;
    shadow_cfg[raced].gap = 700;
    queue_cmd(SCMD_START, 1, 0);
    wait_cycles(4);
    queue_cmd(SCMD_START, 1, 0);
    wait_cycles(4);
    queue_cmd(SCMD_START, 0, raced);
    wait_cycles(4);
    commit_request = 1;
    tick();
    tick();

    // a walk and the raced start are still queued once the raced row of the
    // new bank is read
    while (u_dut.stale_r[raced]) tick();
    if (u_dut.u_exec.before_commit_r < 2)
      sb.fail($sformatf(
              "order race: %0d commands queued at the row read, expected 2 or more",
              u_dut.u_exec.before_commit_r
              ));

    while (u_dut.u_exec.before_commit_r != 0) tick();
    wait_cycles(100);
    if (running[raced]) sb.fail("order race: the start acted with ENABLE of the later bank");
    if (!running[RUNNER]) sb.fail("order race: the running stream stopped");
    wait_cycles(3000);
    stop_all();
  endtask

  // Cycles from now until the command at the head of the queue leaves it,
  // counted from its first cycle at the head.
  task automatic time_head(output int unsigned head_cycles, input int unsigned limit);
    head_cycles = 0;
    while (!u_dut.u_exec.cmd_head_valid && (head_cycles < limit)) begin
      tick();
      head_cycles++;
    end
    head_cycles = 0;
    while (head_cycles < limit) begin
      head_cycles++;
      if (u_dut.u_exec.cmd_pop) break;
      tick();
    end
    tick();
  endtask

  // A start of every stream that a running stream without ENABLE keeps from
  // acting at once walks the groups of 16 streams. With streams to start in
  // every group it takes one cycle per group, with none it acts in one cycle,
  // and after a commit it ends within one cycle per group of the last row read.
  task automatic test_walk();
    localparam int RUNNER = 200;
    localparam int GROUPS = STREAMS / 16;
    // The runner sends one frame per 1,036 bytes, 100 frames in 3,200 cycles.
    localparam int RUNNER_FRAMES = 80;
    int unsigned     head_cycles;
    longint unsigned last_read;
    longint unsigned done_cycle;
    longint unsigned runner_before;
    clear_cfg();
    shadow_cfg[RUNNER].enable = 1;
    shadow_cfg[RUNNER].len_a = 128;
    shadow_cfg[RUNNER].gap = 900;
    for (int group = 0; group < GROUPS; group++) begin
      for (int member = 0; member < 3; member++) begin
        int s = 16 * group + (5 * member + group) % 16;
        if (s == RUNNER) continue;
        shadow_cfg[s].enable = 1;
        shadow_cfg[s].len_a = 64 + 32 * member;
        shadow_cfg[s].gap = 4000 + 16 * s;
        shadow_cfg[s].repeat_count = 3;
      end
    end
    start_runner(RUNNER);

    // streams to start in every group
    runner_before = sb.streams[RUNNER].released;
    queue_cmd(SCMD_START, 1, 0);
    time_head(head_cycles, 1000);
    $display("walk: start of every stream with 16 groups to start took %0d cycles", head_cycles);
    if (head_cycles != GROUPS)
      sb.fail($sformatf("walk: %0d cycles for %0d groups to start", head_cycles, GROUPS));
    wait_cycles(3200);
    if (!running[RUNNER]) sb.fail("walk: the running stream without ENABLE stopped");
    if (sb.streams[RUNNER].released < runner_before + RUNNER_FRAMES)
      sb.fail($sformatf(
              "walk: the running stream sent %0d frames during the walk and after it",
              sb.streams[RUNNER].released - runner_before
              ));
    for (int s = 0; s < STREAMS; s++) begin
      if (shadow_cfg[s].enable && !sb.streams[s].any)
        sb.fail($sformatf("walk: stream %0d sent nothing", s));
    end

    // after a commit, waiting for the rows
    commit_request = 1;
    tick();
    while (sb.pending_bank.size() != 0) tick();
    if (u_dut.stale_r == '0) sb.fail("walk: every row read before the start was written");
    queue_cmd(SCMD_START, 1, 0);
    last_read  = cycle;
    done_cycle = 0;
    while ((done_cycle == 0) || (u_dut.stale_r != '0)) begin
      if (u_dut.stale_r != '0) last_read = cycle;
      if (u_dut.u_exec.cmd_pop) done_cycle = cycle;
      tick();
      if (cycle > last_read + 2000) break;
    end
    $display("walk: start of every stream after a commit ended %0d cycles after the last row read",
             done_cycle - last_read);
    if ((done_cycle == 0) || (done_cycle > last_read + GROUPS))
      sb.fail($sformatf(
              "walk: ended in cycle %0d, last row read in cycle %0d", done_cycle, last_read));
    wait_cycles(3000);

    // nothing to start
    for (int s = 0; s < STREAMS; s++) shadow_cfg[s].enable = 0;
    do_commit();
    wait_refresh();
    queue_cmd(SCMD_START, 1, 0);
    time_head(head_cycles, 1000);
    $display("walk: start of every stream with nothing to start took %0d cycles", head_cycles);
    if (head_cycles != 1) sb.fail($sformatf("walk: %0d cycles with nothing to start", head_cycles));
    wait_cycles(200);
    if (!running[RUNNER]) sb.fail("walk: the running stream without ENABLE stopped");
    stop_all();
  endtask

  // A start written in the first cycles after a transmit reset waits until
  // the sweep reads its row, and a commit written behind it must not change
  // what it reads. The commit clears ENABLE, and the stream must run.
  task automatic test_order_reset();
    localparam int RACED = 255;
    clear_cfg();
    shadow_cfg[RACED].enable = 1;
    shadow_cfg[RACED].len_a = 96;
    shadow_cfg[RACED].gap = 700;
    shadow_cfg[RACED].repeat_count = 6;
    do_commit();
    wait_refresh();
    shadow_cfg[RACED].enable = 0;
    apply_reset(0, 40);
    hold_reset = 0;
    tick();
    queue_cmd(SCMD_START, 0, RACED);
    wait_cycles(4);
    if (!u_dut.stale_r[RACED] || !u_dut.u_exec.cmd_head_valid)
      sb.fail("order after a reset: the start is not waiting for its row");
    commit_request = 1;
    tick();
    tick();
    wait_cycles(600);
    // its six frames can all be released by now
    if (!running[RACED] && !sb.streams[RACED].any)
      sb.fail("order after a reset: the start written before the commit did not act");
    wait_idle(20000);
    stop_all();
  endtask

  function automatic bit row_granted(int unsigned row);
    return tbl_req.req && tbl_rsp.ready[tbl_req.bank] && (tbl_req.row == TX_SID_W'(row));
  endfunction

  // A timed start whose START has passed is placed by its row's visit a few
  // cycles before its key enters the window. The first frames of 64 rate
  // streams are keyed 8 bytes apart around that key, so the release runs once
  // a cycle and each pick goes to the stream just released. Frame 0 then waits
  // in the pick, and the frames keyed after it must wait for it. Each round
  // places frame 0 one cycle further from the window.
  task automatic test_timed_order();
    localparam int TIMED = 100;
    localparam int CLUSTER = 64;
    localparam int BEFORE = 48;  // cluster frames keyed ahead of frame 0
    localparam int ROUNDS = 8;
    localparam longint unsigned VISIT_CYCLES = TBL_RD_LAT + 8;  // table grant to visit result
    localparam longint unsigned SWEEP_CYCLES = 2 * STREAMS;
    longint unsigned visit;
    longint unsigned first_key;
    longint unsigned cluster_key;
    longint unsigned last_key;
    int unsigned     released;
    int unsigned     passed;
    bit              timed_seen;

    clear_cfg();
    for (int s = 0; s < CLUSTER; s++) begin
      shadow_cfg[s].enable = 1;
      shadow_cfg[s].mode = MODE_RATE;
      shadow_cfg[s].period = 40000;
      shadow_cfg[s].repeat_count = 3;
    end
    shadow_cfg[TIMED].enable = 1;
    shadow_cfg[TIMED].len_a = 128;
    shadow_cfg[TIMED].gap = 20000;
    shadow_cfg[TIMED].repeat_count = 1;
    shadow_cfg[TIMED].start_at = 1;

    for (int round = 0; round < ROUNDS; round++) begin
      // The commit also drops the load bound of the round before.
      shadow_cfg[TIMED].start_time = tod_of(tod_units);
      do_commit();
      wait_refresh();

      // the visit two sweeps after a read of the row
      while (!row_granted(TIMED)) tick();
      visit = stime + WORD_BYTES * (VISIT_CYCLES + 2 * SWEEP_CYCLES);
      first_key = (visit + LOOKAHEAD + 2 * WORD_BYTES + WORD_BYTES * (round + 1)) & KEY_MASK;

      // cluster starts, done well before the timed start
      while (key_earlier(stime, visit - WORD_BYTES * 560)) tick();
      for (int i = 0; i < CLUSTER; i++) begin
        cluster_key = (i < BEFORE) ? first_key - 8 * (BEFORE - i) + 4 :
            first_key + 8 * (i - BEFORE) + 4;
        send_cmd(SCMD_START, 0, i, cluster_key & KEY_MASK);
      end

      // Its own key, the schedule time plus the start lead, is two cycles
      // short of first_key, so START_KEY keys frame 0.
      while (key_earlier(stime, first_key - START_LEAD - 3 * WORD_BYTES)) tick();
      send_cmd(SCMD_START, 0, TIMED, first_key);

      last_key   = 0;
      released   = 0;
      passed     = 0;
      timed_seen = 0;
      for (int waited = 0; (waited < 3000) && (released < CLUSTER + 1); waited++) begin
        tick();
        if (desc_valid && desc_ready) begin
          if ((released != 0) && key_earlier(desc.key, last_key)) begin
            sb.fail($sformatf(
                    "timed order, round %0d: stream %0d key %0d released after key %0d",
                    round,
                    desc.stream,
                    desc.key,
                    last_key
                    ));
          end
          if (desc.stream == TX_SID_W'(TIMED)) begin
            timed_seen = 1;
            if (desc.key != STIME_W'(first_key)) begin
              sb.fail(
                  $sformatf(
                  "timed order, round %0d: frame 0 key %0d expected %0d", round, desc.key, first_key
                  ));
            end
          end else if (!timed_seen && key_earlier(first_key, desc.key)) begin
            passed++;
          end
          last_key = desc.key;
          released++;
        end
      end
      $display("timed order, round %0d: frame 0 at key %0d, %0d later frames released ahead",
               round, first_key, passed);
      if (!timed_seen) sb.fail($sformatf("timed order, round %0d: frame 0 not released", round));
      stop_all();
    end
  endtask

  initial begin
    sb = new();
    trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("wrap_start_key=%d", wrap_start_key)) wrap_start_key = 84;
    cycle = 0;
    stime_count = 0;
    ready_percent = 100;
    grant_percent = 100;
    grant_one_in_four = 0;
    cmd_request = 0;
    commit_request = 0;
    quiet_cycles = 0;
    commit_cycle = 0;
    gen_bank = 1'b0;
    hold_reset = 1;
    whole_reset = 1;
    rst_n = 1'b0;
    cmd = '0;
    commit = 1'b0;
    tbl_rsp = '0;
    desc_ready = 1'b0;
    stime = '0;
    shadow_mix = reset_mix();
    mix = mix_port(shadow_mix);
    increment = {INC_NS_DEFAULT, INC_FRAC_DEFAULT};
    tod_units = 0;
    jump_wait = 1'b0;
    jump = 1'b0;
    jump_countdown = 0;
    gate_launch = 1'b0;
    skip_sel = '0;
    any_key_valid = 0;
    for (int s = 0; s < STREAMS; s++) begin
      abs_on[s] = 0;
      abs_commit_wait[s] = 0;
      shadow_cfg[s] = idle_cfg();
      table_rows[0][s] = cfg_row(shadow_cfg[s]);
      table_rows[1][s] = cfg_row(shadow_cfg[s]);
    end
    wait_cycles(5);
    hold_reset = 0;
    tick();
    wait_refresh();

    case (test_name)
      "all": begin
        test_line_rate();
        test_capacity();
        test_fast_rate();
        test_restart();
        test_random();
        test_reset();
        test_commit256();
        test_pipeline_kill();
        test_wrap();
        test_lengths();
        test_burst();
        test_timed();
        test_absolute();
        test_abs256();
        test_order();
        test_order_race();
        test_walk();
      end
      "reload_other": begin
        test_reload_other(4000, 2428);
        test_reload_other(10000, 12);
      end
      "commit_issue": test_commit_issue();
      "order": test_order();
      "order_race": test_order_race();
      "order_reset": test_order_reset();
      "timed_order": test_timed_order();
      "walk": test_walk();
      "timed": test_timed();
      "absolute": test_absolute();
      "abs256": test_abs256();
      "lengths": test_lengths();
      "burst": test_burst();
      "line_rate": test_line_rate();
      "capacity": test_capacity();
      "fast_rate": test_fast_rate();
      "commit256": test_commit256();
      "restart": test_restart();
      "random": test_random();
      "reset": test_reset();
      "pipeline_kill": test_pipeline_kill();
      "wrap": test_wrap();
      "shared_line_rate": test_shared_line_rate();
      "pick": begin
        test_wrap();
        test_shared_line_rate();
      end
      default: sb.fail($sformatf("unknown test %s", test_name));
    endcase

    $display("test %s: frames %0d, clamped keys %0d, errors %0d", test_name, sb.frames, sb.clamps,
             sb.errors);
    if (sb.errors != 0) $fatal(1, "errors: %0d", sb.errors);
    $display("RESULT: PASS");
    $finish;
  end

endmodule
