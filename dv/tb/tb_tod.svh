// Time-of-day reference: T(n) in units of 2^-32 ns, piecewise linear between host commands.
class tb_tod_model;
  typedef struct {
    longint unsigned cycle;
    bit [127:0]      value;
    bit [63:0]       inc;
  } epoch_t;

  localparam bit [63:0] RESET_INC = {32'd2, 32'h8F5C28F4};

  epoch_t epochs[$];
  bit [63:0] base_inc;  // TOD_INC, which a slew adds to

  typedef enum int {
    CMD_SET,
    CMD_STEP,
    CMD_SLEW,
    CMD_INC
  } command_e;

  // host command with an effect cycle still to be found
  bit pending;
  command_e pending_kind;
  longint unsigned pending_first;
  longint unsigned pending_last;
  longint signed pending_a;
  longint signed pending_b;

  function new();
    reset();
  endfunction

  function void reset();
    epoch_t first;
    first.cycle = 0;
    first.value = '0;
    first.inc = RESET_INC;
    epochs = {};
    epochs.push_back(first);
    base_inc = RESET_INC;
    pending = 0;
  endfunction

  static function bit [127:0] to_units(longint unsigned sec, longint unsigned ns, bit [31:0] frac);
    bit [127:0] total_ns;
    total_ns = 128'(sec) * 128'(NS_PER_SEC) + 128'(ns);
    return (total_ns << 32) | 128'(frac);
  endfunction

  function int epoch_index(longint unsigned n);
    for (int i = epochs.size() - 1; i >= 0; i--) begin
      if (epochs[i].cycle <= n) return i;
    end
    return 0;
  endfunction

  function bit [127:0] at(longint unsigned n);
    int i;
    i = epoch_index(n);
    return epochs[i].value + 128'(n - epochs[i].cycle) * 128'(epochs[i].inc);
  endfunction

  function bit [63:0] inc_at(longint unsigned n);
    return epochs[epoch_index(n)].inc;
  endfunction

  function bit [127:0] column_units(longint unsigned n, int k);
    bit [63:0] quarter;
    quarter = inc_at(n) >> 2;
    return at(n) + 128'(k) * 128'(quarter);
  endfunction

  // Transmit time: rounded to the nearest nanosecond
  function void tx_stamp(longint unsigned n, int k, output bit [31:0] sec, output bit [31:0] ns);
    bit [127:0] point;
    longint unsigned total_ns;
    point = column_units(n, k) + 128'h8000_0000;
    total_ns = 64'(point >> 32);
    sec = 32'(total_ns / NS_PER_SEC);
    ns = 32'(total_ns % NS_PER_SEC);
  endfunction

  // Receive stamp: truncated to 8 fraction bits, returned as total ns * 256
  function bit [71:0] rx_stamp_ns8(longint unsigned n, int k);
    bit [127:0] point;
    point = column_units(n, k);
    return 72'(point >> 24);
  endfunction

  function void add_epoch(longint unsigned cycle, bit [127:0] value, bit [63:0] inc);
    epoch_t e;
    e.cycle = cycle;
    e.value = value;
    e.inc   = inc;
    while (epochs.size() > 1 && epochs[$].cycle >= cycle) void'(epochs.pop_back());
    epochs.push_back(e);
  endfunction

  function void apply_set(longint unsigned cycle, longint unsigned sec, longint unsigned ns);
    add_epoch(cycle, to_units(sec, ns, 0), inc_at(cycle));
  endfunction

  function void apply_step(longint unsigned cycle, longint signed step_sec,
                           longint unsigned step_ns);
    bit [127:0] value;
    value = at(cycle) + (128'(step_ns) << 32) +
        ((128'(signed'(step_sec)) * 128'(NS_PER_SEC)) << 32);
    add_epoch(cycle, value, inc_at(cycle));
  endfunction

  // PENDING HOST COMMAND
  // A command takes effect in a cycle of a window after its write; the window is narrowed
  // to one cycle by the first observation that depends on it (a stamp or a ToD read).
  function void pend(command_e kind, longint unsigned first_cycle, longint unsigned last_cycle,
                     longint signed a, longint signed b);
    pending = 1;
    pending_kind = kind;
    pending_first = first_cycle;
    pending_last = last_cycle;
    pending_a = a;
    pending_b = b;
  endfunction

  function void pend_set(longint unsigned first_cycle, longint unsigned last_cycle,
                         longint unsigned sec, longint unsigned ns);
    pend(CMD_SET, first_cycle, last_cycle, longint'(sec), longint'(ns));
  endfunction

  function void apply(command_e kind, longint unsigned e, longint signed a, longint signed b);
    case (kind)
      CMD_SET:  add_epoch(e, to_units(a, b, 0), inc_at(e));
      CMD_STEP: apply_step(e, a, longint'(b));
      CMD_INC: begin
        base_inc = 64'(a);
        add_epoch(e, at(e), base_inc);
      end
      // a new slew restarts from TOD_INC, also while an earlier one runs
      default: begin
        add_epoch(e, at(e), base_inc + 64'(a));
        add_epoch(e + longint'(b), at(e + longint'(b)), base_inc);
      end
    endcase
  endfunction

  // Finds the effect cycle that gives the stamp seen at (n, k); returns 0 when none does
  function bit resolve_set(longint unsigned n, int k, bit [31:0] seen_sec, bit [31:0] seen_ns);
    bit [31:0] sec;
    bit [31:0] ns;
    epoch_t saved[$];
    saved = epochs;
    for (longint unsigned e = pending_first; e <= pending_last; e++) begin
      epochs = saved;
      apply(pending_kind, e, pending_a, pending_b);
      tx_stamp(n, k, sec, ns);
      if (sec == seen_sec && ns == seen_ns) begin
        pending = 0;
        $display("[tod] %s agrees with an effect in cycle %0d", pending_kind.name(), e);
        return 1;
      end
    end
    epochs = saved;
    return 0;
  endfunction

  // Same from a host read of T seen in one of the cycles first to last
  function bit resolve_read(longint unsigned first, longint unsigned last, bit [127:0] seen);
    epoch_t saved[$];
    saved = epochs;
    for (longint unsigned e = pending_first; e <= pending_last; e++) begin
      epochs = saved;
      apply(pending_kind, e, pending_a, pending_b);
      for (longint unsigned m = first; m <= last; m++) begin
        if (at(m) == seen) begin
          pending = 0;
          $display("[tod] %s agrees with an effect in cycle %0d", pending_kind.name(), e);
          return 1;
        end
      end
    end
    epochs = saved;
    return 0;
  endfunction

  // Same from a PPS capture of T(n)
  function bit resolve_capture(longint unsigned n, bit [127:0] seen);
    epoch_t saved[$];
    saved = epochs;
    for (longint unsigned e = pending_first; e <= pending_last; e++) begin
      epochs = saved;
      apply(pending_kind, e, pending_a, pending_b);
      if (at(n) == seen) begin
        pending = 0;
        $display("[tod] %s agrees with an effect in cycle %0d", pending_kind.name(), e);
        return 1;
      end
    end
    epochs = saved;
    return 0;
  endfunction

  // Whether a host read of T seen in one of the cycles first to last agrees with the model
  function bit read_matches(longint unsigned first, longint unsigned last, bit [127:0] seen);
    for (longint unsigned m = first; m <= last; m++) if (at(m) == seen) return 1;
    return 0;
  endfunction
endclass
