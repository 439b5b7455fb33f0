// STREAM GENERATOR AND BUILDER SETTINGS
// Limits are set by the test before each draw. Lengths, periods and gaps are in bytes.
class tb_cfg_stream;
  int unsigned     length_min = 64;
  int unsigned     length_max = 1518;
  int unsigned     step_max = 700;
  int unsigned     gap_min = 0;
  int unsigned     gap_max = 3000;
  longint unsigned period_min = 2500;
  longint unsigned period_max = 4000;
  int unsigned     remainder_limit = 1000;
  int unsigned     burst_gap_min = 0;
  int unsigned     burst_gap_max = 40000;
  int unsigned     abs_period_min = 10000;  // ns
  int unsigned     abs_period_max = 100000;
  int unsigned     offset_max = 20;

  rand int unsigned     length;
  rand int unsigned     length_high;  // top of stepped and random lengths
  rand int unsigned     step;
  rand int unsigned     gap;
  rand longint unsigned period;
  rand int unsigned     remainder;
  rand int unsigned     burst_gap;
  rand int unsigned     abs_period_ns;
  rand bit       [31:0] abs_period_frac;
  rand int unsigned     sig_offset;
  rand bit       [31:0] first_seq;
  rand bit       [31:0] len_seed;
  rand bit       [30:0] prbs_seed;

  constraint c_length {
    length inside {[length_min : length_max]};
    length_high inside {[length : length_max]};
  }
  constraint c_step {step inside {[1 : step_max]};}
  constraint c_gap {gap inside {[gap_min : gap_max]};}
  constraint c_period {
    period inside {[period_min : period_max]};
    remainder < remainder_limit;
  }
  constraint c_burst {burst_gap inside {[burst_gap_min : burst_gap_max]};}
  constraint c_absolute {abs_period_ns inside {[abs_period_min : abs_period_max]};}
  constraint c_offset {sig_offset <= offset_max;}

  function void limit_length(int unsigned low, int unsigned high);
    length_min = low;
    length_max = high;
  endfunction

  function void limit_period(longint unsigned low, longint unsigned high,
                             int unsigned remainders = 1000);
    period_min = low;
    period_max = high;
    remainder_limit = remainders;
  endfunction

  function void limit_gap(int unsigned low, int unsigned high);
    gap_min = low;
    gap_max = high;
  endfunction

  function void limit_burst_gap(int unsigned low, int unsigned high);
    burst_gap_min = low;
    burst_gap_max = high;
  endfunction

  function void limit_abs_period(int unsigned low_ns, int unsigned high_ns);
    abs_period_min = low_ns;
    abs_period_max = high_ns;
  endfunction

  function void draw();
    if (!randomize()) tb_report::error("[cfg] stream settings: no solution within the limits");
  endfunction
endclass

// HEADER MODIFIER
// A counter draws its start, end and step; a random field draws its seed and a mask
// within mask_limit.
class tb_cfg_modifier;
  bit              counter = 1;
  int unsigned     width_min = 8;
  int unsigned     width_max = 32;
  int unsigned     value_max = 100;
  int unsigned     step_max = 40;
  bit       [31:0] mask_limit = '1;

  rand int unsigned        width;
  rand bit          [31:0] start;
  rand bit          [31:0] end_value;
  rand bit          [31:0] step;
  rand bit          [31:0] mask;

  constraint c_width {width inside {[width_min : width_max]};}
  constraint c_counter {
    counter -> start <= value_max && end_value <= value_max && step inside {[1 : step_max]};
  }
  constraint c_mask {(mask & ~mask_limit) == 0;}

  function void draw_counter();
    counter = 1;
    draw();
  endfunction

  function void draw_random(bit [31:0] limit = '1);
    counter = 0;
    mask_limit = limit;
    draw();
  endfunction

  function void draw();
    if (!randomize()) tb_report::error("[cfg] modifier settings: no solution within the limits");
  endfunction
endclass

// TEMPLATE
// One of the given template slots.
class tb_cfg_template;
  int slots[$];
  int unsigned count;

  rand int unsigned pick;

  constraint c_pick {pick < count;}

  function new(int slot_list[$]);
    slots = slot_list;
    count = slot_list.size();
  endfunction

  function int slot();
    return slots[pick];
  endfunction

  function void draw();
    if (!randomize()) tb_report::error("[cfg] template: no slot to pick");
  endfunction
endclass

// CHANNEL
// Fault rates in per mille and the delay in columns, each within its limits.
class tb_cfg_channel;
  int unsigned rate_max = 30;
  int unsigned delay_min = 64;
  int unsigned delay_max = 1300;

  rand int unsigned drop;
  rand int unsigned duplicate;
  rand int unsigned reorder;
  rand int unsigned corrupt;
  rand int unsigned delay_columns;

  constraint c_rates {
    drop <= rate_max;
    duplicate <= rate_max;
    reorder <= rate_max;
    corrupt <= rate_max;
  }
  constraint c_delay {delay_columns inside {[delay_min : delay_max]};}

  function void draw();
    if (!randomize()) tb_report::error("[cfg] channel settings: no solution within the limits");
  endfunction

  function void apply(tb_channel channel);
    channel.set_rates(drop, duplicate, reorder, corrupt);
    channel.delay_columns = delay_columns;
  endfunction
endclass
