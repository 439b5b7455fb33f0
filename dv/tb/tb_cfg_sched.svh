  // SCHEDULER WORDS
  bit [31:0] sched_ext[SCHED_EXT_WORDS];  // extension words X0 to X15
  bit sched_ext_on;  // written to the table with the main words
  static bit [31:0] wrap_pivot = 0;  // seconds below it lie after the 2^32 s wrap

  function int burst_len();
    return (word[W_BURST_LEN][15:0] == 0) ? 1 : int'(word[W_BURST_LEN][15:0]);
  endfunction
  function longint unsigned burst_gap();
    return 64'(word[W_BURST_GAP]);
  endfunction
  function bit [31:0] len_seed();
    return (word[W_LEN_SEED] == 0) ? 32'd1 : word[W_LEN_SEED];
  endfunction
  function bit start_at();
    return word[W_TIME_CTRL][0];
  endfunction
  function bit stop_at();
    return word[W_TIME_CTRL][1];
  endfunction
  // Times are kept past 2^32 s, as the time of day in the model is
  static function longint unsigned unwrap_sec(bit [31:0] sec);
    return (sec < wrap_pivot) ? 64'(sec) + 64'h1_0000_0000 : 64'(sec);
  endfunction
  function bit [127:0] start_time();
    return tod_units(unwrap_sec(sched_ext[X_START_SEC]), sched_ext[X_START_NS],
                     sched_ext[X_START_FRAC]);
  endfunction
  function bit [127:0] stop_time();
    return tod_units(unwrap_sec(sched_ext[X_STOP_SEC]), sched_ext[X_STOP_NS], 0);
  endfunction
  function bit [127:0] abs_period();
    return tod_units(
        sched_ext[X_ABS_PERIOD_SEC], sched_ext[X_ABS_PERIOD_NS], sched_ext[X_ABS_PERIOD_FRAC]);
  endfunction

  function void set_burst(int length, int gap_bytes, int frames_per_burst, int burst_gap_bytes);
    set_fixed_gap(length, gap_bytes);
    word[W_GEN_CTRL][1:0] = 2;
    word[W_BURST_LEN] = frames_per_burst;
    word[W_BURST_GAP] = burst_gap_bytes;
  endfunction

  function void set_lengths(int kind, int low, int high, bit [31:0] seed);
    word[W_GEN_CTRL][5:4] = 2'(kind);
    word[W_LEN_A] = low;
    word[W_LEN_B] = high;
    word[W_LEN_SEED] = seed;
  endfunction

  // Times are in 2^-32 ns
  function void set_start_time(bit [127:0] units);
    bit [95:0] total_ns = 96'(units >> 32);
    sched_ext_on = 1;
    sched_ext[X_START_SEC] = 32'(total_ns / NS_PER_SEC);
    sched_ext[X_START_NS] = 32'(total_ns % NS_PER_SEC);
    sched_ext[X_START_FRAC] = units[31:0];
  endfunction

  function void set_stop_time(bit [127:0] units);
    bit [95:0] total_ns = 96'(units >> 32);
    sched_ext_on = 1;
    sched_ext[X_STOP_SEC] = 32'(total_ns / NS_PER_SEC);
    sched_ext[X_STOP_NS] = 32'(total_ns % NS_PER_SEC);
  endfunction

  function void set_absolute(int length, bit [127:0] start_units, bit [127:0] period_units);
    bit [95:0] total_ns = 96'(period_units >> 32);
    set_fixed_gap(length, 0);
    word[W_GEN_CTRL][1:0] = 3;
    set_start_time(start_units);
    sched_ext[X_ABS_PERIOD_SEC] = 32'(total_ns / NS_PER_SEC);
    sched_ext[X_ABS_PERIOD_NS] = 32'(total_ns % NS_PER_SEC);
    sched_ext[X_ABS_PERIOD_FRAC] = period_units[31:0];
  endfunction
