// Scheduler registers, stream words and limits of the interface specification.

// SCHEDULER CONTROL
localparam bit [19:0] REG_MIX_LEN = 20'h00100;
localparam bit [19:0] REG_MIX_WEIGHT = 20'h00120;
localparam bit [19:0] REG_ABS_SKIP_SELECT = 20'h00140;
localparam bit [19:0] REG_ABS_SKIP_COUNT = 20'h00144;
localparam int MIX_ENTRIES = 8;
localparam int STATUS_TOD_WAIT = 4;

// STREAM TABLE WORDS
localparam int W_BURST_LEN = 11;
localparam int W_BURST_GAP = 12;
localparam int W_LEN_SEED = 13;
localparam int W_TIME_CTRL = 14;

// EXTENSION WORDS
localparam int X_START_SEC = 0;
localparam int X_START_NS = 1;
localparam int X_START_FRAC = 2;
localparam int X_STOP_SEC = 3;
localparam int X_STOP_NS = 4;
localparam int X_ABS_PERIOD_SEC = 5;
localparam int X_ABS_PERIOD_NS = 6;
localparam int X_ABS_PERIOD_FRAC = 7;
localparam int SCHED_EXT_WORDS = 16;

// TIMING
localparam longint unsigned ABS_START_SKIP_NS = 2400;
localparam longint unsigned ABS_RELOAD_SKIP_NS = 1000;  // reload candidate that starts a skip
localparam longint unsigned LOOKAHEAD_BYTES = 24576;
localparam int ABS_START_LOAD_CYCLES = 300;  // start command to the load of START
localparam int TOD_WAIT_CYCLES = 2616;
localparam int ORDER_FREE_BYTES = 16;

localparam int MIX_RESET_LEN[MIX_ENTRIES] = '{64, 128, 256, 512, 888, 1024, 1280, 1518};

// Time of day in 2^-32 ns from seconds, nanoseconds and fraction
function automatic bit [127:0] tod_units(longint unsigned sec, longint unsigned ns,
                                         bit [31:0] frac = 0);
  return ((128'(sec) * 128'(NS_PER_SEC) + 128'(ns)) << 32) | 128'(frac);
endfunction

function automatic bit [127:0] ns_units(longint unsigned ns);
  return 128'(ns) << 32;
endfunction
