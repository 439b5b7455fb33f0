// Unit testbench of the transmit MII encoder against a port-rule model.
module tb_tx_enc;
  import vt_pkg::*;
  import vt_tx_enc_pkg::LAUNCH_DESC_N;

  import "DPI-C" function int unsigned tb_tx_crc32(
    input int unsigned crc,
    input longint unsigned data,
    input int nbytes
  );

  import "DPI-C" function int unsigned tb_tx_sum16(
    input int unsigned sum,
    input longint unsigned data,
    input int nbytes
  );

  import "DPI-C" function int unsigned tb_tx_fold16(input int unsigned sum);

  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int DRAIN_CYCLES = 20_000;
  localparam int unsigned BASE_SEC = 5;
  localparam longint unsigned BASE_NS = 999_990_000;
  localparam longint unsigned FRAC_ONE = 64'd1 << 32;
  localparam longint unsigned SECOND = 64'd1_000_000_000 << 32;  // ns and fraction
  localparam longint unsigned INC_NOMINAL = {24'd0, INC_NS_DEFAULT, INC_FRAC_DEFAULT};
  localparam int GATE_PULSE_LEAD = 9;  // o_gate_launch to the start at the port
  localparam longint MIN_LEAD = 8192;  // bytes from release to key
  localparam int LINE_FRAMES = 100_000;
  // Launch error bound at the reset increment: under 0.64 ns in fraction units
  localparam longint LATE_BOUND = 64'd2_748_779_069;
  localparam int RANDOM_FRAMES = 1200;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic blk_rst_n = 1'b0;
  logic tx_reset = 1'b0;
  logic tx_rst_n;
  longint cycle = 0;
  bit rst_prev = 1'b0;  // transmit reset as sampled at the last edge
  bit rst_prev2 = 1'b0;

  always #1 clk = ~clk;

  assign tx_rst_n = blk_rst_n && !tx_reset;

  // DUT
  logic beat_valid = 1'b0;
  beat_t beat = '0;
  frame_info_t info = '0;
  logic beat_ready;
  stime_t stime = '0;
  ts_t col_ts[COL_N];
  logic [7:0] ipg = 8'd12;
  logic [MII_DW-1:0] mii_data;
  logic [MII_CW-1:0] mii_ctrl;
  tx_evt_t evt;
  gate_time_t gate_time;
  logic gate_launch;
  logic [GATE_NUM_W-1:0] gate_free;
  logic desc_valid = 1'b0;
  launch_desc_t desc = '0;
  logic csum_skip;

  vt_tx_enc u_dut (
      .i_clk        (clk),
      .i_rst_n      (tx_rst_n),
      .i_beat_valid (beat_valid),
      .i_beat       (beat),
      .i_info       (info),
      .o_beat_ready (beat_ready),
      .i_desc_valid (desc_valid),
      .i_desc       (desc),
      .i_stime      (stime),
      .i_col_ts     (col_ts),
      .i_gate_time  (gate_time),
      .i_gate_free  (gate_free),
      .i_ipg        (ipg),
      .o_mii_data   (mii_data),
      .o_mii_ctrl   (mii_ctrl),
      .o_evt        (evt),
      .o_gate_launch(gate_launch),
      .o_csum_skip  (csum_skip)
  );

  // TIME MODEL
  // The time of day of word n (schedule time 32n) follows segments, each a
  // start time and an increment, as the time-of-day unit does between host
  // commands. Column k is k quarter increments after its word. The first
  // segment puts a seconds rollover early in the run.
  typedef struct {
    int unsigned     sec;
    longint unsigned nf;   // ns * 2^32 + fraction
  } mtime_t;

  typedef struct {
    longint          from_word;
    mtime_t          time_;
    longint unsigned inc;
  } segment_t;

  segment_t segments[$];
  int gate_unwrap_pct = 0;  // gate views shown in the seconds before
  int gate_views_unwrapped = 0;

  function automatic mtime_t add_units(input mtime_t value, input longint signed amount);
    mtime_t result;
    longint unsigned total;
    result = value;
    if (amount >= 0) begin
      total = value.nf + longint'(amount);
      result.sec += 32'(total / SECOND);
      result.nf = total % SECOND;
    end else begin
      while (result.nf < longint'(-amount)) begin
        result.nf += SECOND;
        result.sec--;
      end
      result.nf -= longint'(-amount);
    end
    return result;
  endfunction

  // Seconds wrap, and compare by the sign of their difference.
  function automatic bit time_ge(input mtime_t a, input mtime_t b);
    int signed sec_diff;
    sec_diff = int'(a.sec - b.sec);
    return (sec_diff > 0) || ((sec_diff == 0) && (a.nf >= b.nf));
  endfunction

  // a - b in fraction units, for differences well below a second
  function automatic longint signed time_diff(input mtime_t a, input mtime_t b);
    return longint'(a.nf) - longint'(b.nf) + longint'(int'(a.sec - b.sec)) * longint'(SECOND);
  endfunction

  function automatic segment_t segment_of(input longint word);
    for (int index = segments.size() - 1; index > 0; index--) begin
      if (segments[index].from_word <= word) return segments[index];
    end
    return segments[0];
  endfunction

  function automatic mtime_t tod_of_word(input longint word);
    segment_t seg;
    seg = segment_of(word);
    return add_units(seg.time_, longint'(word - seg.from_word) * longint'(seg.inc));
  endfunction

  function automatic longint unsigned quarter_of_word(input longint word);
    return segment_of(word).inc >> 2;
  endfunction

  // Time of the column at wire byte pos (a multiple of 8)
  function automatic mtime_t tod_of_pos(input longint pos);
    longint word;
    word = pos / WORD_BYTES;
    return add_units(
        tod_of_word(
            word
        ),
        longint'((pos % WORD_BYTES) / COL_BYTES) * longint'(quarter_of_word(
            word))
    );
  endfunction

  function automatic ts_t ts_of_pos(input longint pos);
    mtime_t time_;
    ts_t ts;
    time_ = tod_of_pos(pos);
    if (time_.nf[31]) time_ = add_units(time_, longint'(FRAC_ONE));
    ts.sec = time_.sec;
    ts.ns  = 32'(time_.nf >> 32);
    return ts;
  endfunction

  function automatic tod_t tod_value(input mtime_t time_);
    return {time_.sec, time_.nf[63:32], time_.nf[31:0]};
  endfunction

  // A new segment from a word far enough ahead that no view shown so far
  // changes.
  function automatic void new_segment(input longint unsigned inc, input int unsigned sec,
                                      input longint unsigned nf);
    segment_t seg;
    seg.from_word = longint'(stime) / WORD_BYTES + TX_GATE_LEAD + 4;
    seg.time_ = '{sec: sec, nf: nf};
    seg.inc = inc;
    segments.push_back(seg);
  endfunction

  // The gate view leaves each column in the seconds of column 0, and at
  // times shows the word in the second before, as the time-of-day unit does
  // after a STEP.
  always @(stime) begin
    longint word;
    mtime_t base;
    longint unsigned quarter;
    for (int col = 0; col < COL_N; col++) begin
      col_ts[col] = ts_of_pos(longint'(stime) + WORD_BYTES * TX_STAMP_LEAD + COL_BYTES * col);
    end
    word = longint'(stime) / WORD_BYTES + TX_GATE_LEAD;
    base = tod_of_word(word);
    quarter = quarter_of_word(word);
    if ((base.nf < 64'd1000 << 32) && ($urandom_range(99) < gate_unwrap_pct)) begin
      base.sec--;
      base.nf += SECOND;
      gate_views_unwrapped++;
    end
    gate_time.sec = base.sec;
    gate_time.sec_next = base.sec + 1;
    // The fraction carry is left out of the nanoseconds at random.
    for (int col = 0; col < COL_N; col++) begin
      logic [NS_W:0] ns;
      logic [1:0] carry;
      {ns, gate_time.col[col].frac} = 65'(base.nf) + 65'(col) * 65'(quarter);
      carry = 2'($urandom_range(3));
      if (ns < 33'(carry)) carry = 2'(ns);
      gate_time.col[col].carry = carry;
      for (int index = 0; index < GATE_CARRY_N; index++) begin
        gate_time.col[col].ns[index] = ns - carry + index;
      end
    end
  end

  // FRAMES
  class frame_c;
    int len;
    longint key;
    longint start;  // model start position
    bit exact;  // start given by the model, else bounded only
    bit fcs_err;
    bit sig_valid;
    int sig_pos;
    bit [31:0] sig_crc_part;
    byte unsigned data[];
    bit gated;  // also waits for tod_key
    mtime_t tod_key;
    bit gate_held;  // the model's start set by tod_key
    bit freed;  // gated, but numbered below the freed count
    int edge_phase;  // key this many units after the column before, or 0
    // Transport header and the launch descriptor's checksum fields
    l4_kind_e l4_kind;  // asked for, before the skip rule
    bit l4_v6;
    int l3_pos;  // o
    int l4_pos;  // u
    int csum_pos;  // c
    bit csum_skip;
    bit [15:0] csum_part;
    bit [SIG_LAUNCH_BYTES-1:0] csum_mask;
    bit csum_odd;
  endclass

  function automatic bit [31:0] crc_bytes(input byte unsigned bytes[$]);
    bit [31:0] crc;
    longint unsigned chunk;
    int count;
    crc   = 0;
    chunk = 0;
    count = 0;
    foreach (bytes[index]) begin
      chunk[8*count+:8] = bytes[index];
      count++;
      if (count == 8) begin
        crc   = tb_tx_crc32(crc, chunk, 8);
        chunk = 0;
        count = 0;
      end
    end
    if (count != 0) begin
      crc = tb_tx_crc32(crc, chunk, count);
    end
    return crc;
  endfunction

  // TRANSPORT CHECKSUM MODEL
  // One's-complement sum as the specification defines it: 0 for an integer
  // total of 0, otherwise the value from 1 to 0xFFFF equal to the total
  // modulo 0xFFFF.
  function automatic bit [15:0] ones_sum(input longint unsigned total);
    if (total == 0) return 16'h0000;
    return 16'(((total - 1) % 64'hFFFF) + 1);
  endfunction

  function automatic int l4_proto(input frame_c frame);
    return (frame.l4_kind == L4_UDP) ? 17 : 6;
  endfunction

  function automatic bit l4_active(input frame_c frame);
    return (frame.l4_kind != L4_NONE) && !frame.csum_skip;
  endfunction

  // Byte at frame position pos is a launch-time byte of the signature
  function automatic bit launch_byte(input frame_c frame, input int pos);
    int index;
    index = pos - frame.sig_pos;
    return frame.sig_valid && (((index >= 0) && (index < SIG_STAMP_BYTES)) ||
                               ((index >= SIG_CRC_SPAN) && (index < SIG_BYTES)));
  endfunction

  // Integer total of the pseudo-header words and the segment words of
  // bytes (frame bytes 0 to L-5), the checksum field taken as zero. With
  // zero_launch, the launch-time signature bytes are taken as zero too.
  function automatic longint unsigned l4_total(input frame_c frame, input byte unsigned bytes[$],
                                               input bit zero_launch);
    longint unsigned total;
    int first;
    int last;
    int value;
    total = 0;
    first = frame.l4_v6 ? frame.l3_pos + 8 : frame.l3_pos + 12;
    last  = frame.l4_v6 ? frame.l3_pos + 39 : frame.l3_pos + 19;
    for (int pos = first; pos <= last; pos += 2) begin
      total += {bytes[pos], bytes[pos+1]};
    end
    total += l4_proto(frame);
    total += frame.len - FCS_BYTES - frame.l4_pos;
    for (int pos = frame.l4_pos; pos <= frame.len - 5; pos++) begin
      value = bytes[pos];
      if ((pos == frame.csum_pos) || (pos == frame.csum_pos + 1)) value = 0;
      if (zero_launch && launch_byte(frame, pos)) value = 0;
      total += ((pos - frame.l4_pos) % 2 == 0) ? (value << 8) : value;
    end
    return total;
  endfunction

  // Expected wire bytes of a frame, FCS included.
  function automatic void expected_bytes(input frame_c frame, output byte unsigned bytes[$]);
    byte unsigned sig[$];
    ts_t ts;
    bit [31:0] crc;
    bit [15:0] field;
    bytes = {};
    for (int index = 0; index < frame.len - FCS_BYTES; index++) begin
      bytes.push_back(frame.data[index]);
    end
    if (frame.sig_valid) begin
      ts = ts_of_pos(frame.start);
      for (int index = 0; index < 4; index++) begin
        bytes[frame.sig_pos+index]   = ts.sec[8*(3-index)+:8];
        bytes[frame.sig_pos+4+index] = ts.ns[8*(3-index)+:8];
      end
      sig = {};
      for (int index = 0; index < SIG_CRC_SPAN; index++) begin
        sig.push_back(bytes[frame.sig_pos+index]);
      end
      crc = crc_bytes(sig);
      for (int index = 0; index < 4; index++) begin
        bytes[frame.sig_pos+SIG_CRC_SPAN+index] = crc[8*index+:8];
      end
    end
    if (l4_active(frame)) begin
      field = ~ones_sum(l4_total(frame, bytes, 1'b0));
      if ((frame.l4_kind == L4_UDP) && (field == 16'h0000)) field = 16'hFFFF;
      bytes[frame.csum_pos]   = field[15:8];
      bytes[frame.csum_pos+1] = field[7:0];
    end
    crc = crc_bytes(bytes);
    if (frame.fcs_err) begin
      crc = ~crc;
    end
    for (int index = 0; index < FCS_BYTES; index++) begin
      bytes.push_back(crc[8*index+:8]);
    end
  endfunction

  // PORT RULE MODEL
  bit model_prev = 1'b0;
  longint model_end = 0;  // terminate position of the previous frame
  int model_dic = 0;
  int errors = 0;
  int inside_keys = 0;  // keys inside the previous frame
  int late_keys = 0;  // starts held by the key
  int gate_held = 0;  // gated starts held by the time-of-day key alone
  int gate_inside = 0;  // time-of-day keys inside the previous frame

  function automatic longint round_up8(input longint value);
    return ((value + 7) / 8) * 8;
  endfunction

  // First column at or after pos whose time is at or after the key
  function automatic longint gate_column(input longint pos, input mtime_t tod_key);
    longint place;
    place = pos;
    while (!time_ge(
        tod_of_pos(place), tod_key
    )) begin
      place += COL_BYTES;
    end
    return place;
  endfunction

  function automatic longint model_place(input frame_c frame, input int port_ipg);
    longint cand;
    longint place;
    longint key;
    int len;
    int gap_frac;
    int ipg_eff;
    key = frame.key;
    len = frame.len;
    ipg_eff = (port_ipg < PORT_IPG_MIN) ? PORT_IPG_MIN : port_ipg;
    if (!model_prev) begin
      place = round_up8(key);
      if (frame.gated && !frame.freed) begin
        place = gate_column(place, frame.tod_key);
      end
    end else begin
      cand = model_end + ipg_eff;
      gap_frac = int'(cand % 8);
      if (gap_frac == 0) begin
      end else if (model_dic + gap_frac <= DIC_MAX) begin
        cand = cand - gap_frac;
        model_dic = model_dic + gap_frac;
      end else begin
        cand = cand + 8 - gap_frac;
        model_dic = (model_dic > 8 - gap_frac) ? model_dic - (8 - gap_frac) : 0;
      end
      if (key < model_end) begin
        inside_keys++;
      end
      place = (key > cand) ? round_up8(key) : cand;
      if (frame.gated && !frame.freed) begin
        if (!time_ge(frame.tod_key, tod_of_pos(model_end - model_end % COL_BYTES))) begin
          gate_inside++;
        end
        if (gate_column(place, frame.tod_key) > place) begin
          gate_held++;
          frame.gate_held = 1'b1;
        end
        place = gate_column(place, frame.tod_key);
      end
      if (place > cand) begin
        model_dic = 0;
        late_keys++;
      end
    end
    model_prev = 1'b1;
    model_end  = place + PREAMBLE_BYTES + len;
    return place;
  endfunction

  // GENERATOR
  // Frames are released in key order once the key is within the lookahead,
  // which is what the scheduler does.
  typedef enum int {
    LEN_SHORT,
    LEN_MIX,
    LEN_RAMP,
    LEN_LONG_SHORT,
    LEN_HEADERS,  // 64 to 200 bytes, around the shortest corrected frames
    LEN_JUMBO_BEHIND  // as many 64-byte frames as the encoder holds, then 9,216
  } len_kind_e;

  frame_c drive_q[$];
  frame_c expect_q[$];
  int gen_left = 0;
  longint gen_key = 0;
  len_kind_e gen_len_kind = LEN_SHORT;
  int gen_gap_kind = 0;  // 0 fixed 12-byte gap, 1 random
  longint gen_lookahead = LOOKAHEAD_BYTES;
  longint gen_lead = MIN_LEAD;
  longint mon_last_end = 0;  // terminate position of the last frame seen
  int valid_gap_pct = 0;
  int split_sigs = 0;
  int frames_sent = 0;
  int frames_generated = 0;
  int phase_first_frame = 0;
  int model_ipg_q[$];  // port gap the model takes for each next frame, when given
  int gen_gate_pct = 0;  // frames gated on the time of day
  int gen_gate_kind = -1;  // one kind of time-of-day key, or any when negative
  int gate_exact_keys = 0;  // keys equal to a column time
  int gen_freed = 0;  // gated frames still to generate below the freed count
  longint gated_generated = 0;
  longint gated_launched = 0;  // gate pulses seen
  longint free_until = 0;  // gated frames numbered below it start without the gate
  int edge_phase = 0;  // fraction units after the column before, for edge keys
  int gen_l4_pct = 0;  // frames with a UDP or TCP header that ask for the correction
  int gen_sig_pct = -1;  // frames with a signature, or the gap kind's default when negative
  int gen_zero_pct = 0;  // corrected frames whose sum is made 0xFFFF
  int zero_forced = 0;

  // Time-of-day key of a gated frame, placed against its schedule-time key
  function automatic mtime_t pick_tod_key(input frame_c frame);
    longint pos;
    longint signed delta;
    longint signed quarter;
    int kind;
    kind = (gen_gate_kind >= 0) ? gen_gate_kind : $urandom_range(9);
    pos = round_up8(frame.key);
    quarter = longint'(quarter_of_word(pos / WORD_BYTES));
    case (kind)
      // Passed long ago, in this or an earlier second
      0: return add_units(tod_of_pos(pos), -longint'($urandom_range(2_000_000, 1)) * 64'd1000);
      // The schedule-time key's own column
      1: begin
        gate_exact_keys++;
        return tod_of_pos(pos);
      end
      // Far behind the schedule-time key, so that frames queue behind it
      2: pos = pos + COL_BYTES * $urandom_range(3000, 100);
      // Inside the previous frame
      3: begin
        if (model_prev && (model_end > 64)) begin
          pos = model_end - model_end % COL_BYTES - COL_BYTES * $urandom_range(8, 0);
        end
      end
      // Just after the time of the column before a column a few columns on,
      // which is the largest lateness the column grid allows
      5: begin
        pos = pos + COL_BYTES * $urandom_range(6, 1);
        edge_phase = (edge_phase % 4) + 1;
        frame.edge_phase = edge_phase;
        return add_units(tod_of_pos(pos - COL_BYTES), edge_phase);
      end
      // A few columns either side of the schedule-time key
      default: pos = pos + COL_BYTES * $urandom_range(40, 0) - COL_BYTES * $urandom_range(12, 0);
    endcase
    if (pos < COL_BYTES) pos = COL_BYTES;
    case ($urandom_range(
        5
    ))
      0: delta = 0;
      1: delta = 1;
      2: delta = -1;
      3: delta = -(longint'($urandom) % quarter);
      default: delta = longint'($urandom) % quarter;
    endcase
    if (delta == 0) gate_exact_keys++;
    return add_units(tod_of_pos(pos), delta);
  endfunction

  function automatic int pick_len();
    int roll;
    if (gen_len_kind == LEN_SHORT) begin
      return FRAME_MIN;
    end
    if (gen_len_kind == LEN_RAMP) begin
      return FRAME_MIN + (frames_generated % 6);
    end
    if (gen_len_kind == LEN_LONG_SHORT) begin
      return (((frames_generated - phase_first_frame) % 2) == 0) ? FRAME_MAX : FRAME_MIN;
    end
    if (gen_len_kind == LEN_HEADERS) begin
      return $urandom_range(200, 64);
    end
    if (gen_len_kind == LEN_JUMBO_BEHIND) begin
      return (((frames_generated - phase_first_frame) % (LAUNCH_DESC_N + 1)) == LAUNCH_DESC_N) ?
          FRAME_MAX : FRAME_MIN;
    end
    roll = $urandom_range(99);
    if (roll < 10) begin
      return (roll < 3) ? 64 : (roll < 5) ? 65 : (roll < 7) ? 68 : (roll < 9) ? 69 : FRAME_MAX;
    end else if (roll < 55) begin
      return $urandom_range(128, 64);
    end else if (roll < 85) begin
      return $urandom_range(1518, 129);
    end else if (roll < 96) begin
      return $urandom_range(4000, 1519);
    end
    return $urandom_range(FRAME_MAX, 4001);
  endfunction

  // TRANSPORT HEADERS
  // Network header at o (mostly 14, 18 or 22, else any even offset up to
  // 44), IPv4 with a header of 20 to 60 bytes or IPv6, then UDP or TCP. Only
  // the bytes that decide the stack are written, the rest stay random.
  function automatic void add_l4_header(input frame_c frame);
    int ihl;
    frame.l4_kind = ($urandom_range(1) == 0) ? L4_UDP : L4_TCP;
    frame.l4_v6 = ($urandom_range(1) == 0);
    frame.l3_pos = ($urandom_range(9) < 6) ? 14 + 4 * $urandom_range(2) : 2 * $urandom_range(22);
    ihl = ($urandom_range(3) == 0) ? $urandom_range(15, 6) : 5;
    frame.l4_pos = frame.l3_pos + (frame.l4_v6 ? 40 : 4 * ihl);
    frame.csum_pos = frame.l4_pos + ((frame.l4_kind == L4_UDP) ? 6 : 16);
    if (frame.l3_pos + 9 < frame.len - FCS_BYTES) begin
      frame.data[frame.l3_pos] = frame.l4_v6 ? 8'h60 : {4'h4, 4'(ihl)};
      frame.data[frame.l3_pos+(frame.l4_v6?6 : 9)] = 8'(l4_proto(frame));
    end
  endfunction

  // Signature bytes cover frame bytes first to last
  function automatic bit sig_covers(input frame_c frame, input int first, input int last);
    return frame.sig_valid && (frame.sig_pos <= last) && (frame.sig_pos + SIG_BYTES - 1 >= first);
  endfunction

  // Makes the sum of a frame that will be corrected 0xFFFF by changing one
  // payload word that neither the signature nor the checksum field covers.
  // The stamp is that of the model's start.
  function automatic void force_zero_sum(input frame_c frame);
    byte unsigned bytes[$];
    ts_t ts;
    bit [31:0] crc;
    byte unsigned sig[$];
    bit [15:0] sum;
    int pos;
    int value;
    pos = frame.csum_pos + 2 + ((frame.csum_pos + 2 - frame.l4_pos) % 2);
    while ((pos + 1 <= frame.len - 5) && sig_covers(frame, pos, pos + 1)) pos += 2;
    if (pos + 1 > frame.len - 5) return;
    bytes = {};
    foreach (frame.data[index]) bytes.push_back(frame.data[index]);
    if (frame.sig_valid) begin
      ts = ts_of_pos(frame.start);
      for (int index = 0; index < 4; index++) begin
        bytes[frame.sig_pos+index]   = ts.sec[8*(3-index)+:8];
        bytes[frame.sig_pos+4+index] = ts.ns[8*(3-index)+:8];
      end
      sig = {};
      for (int index = 0; index < SIG_CRC_SPAN; index++) sig.push_back(bytes[frame.sig_pos+index]);
      crc = crc_bytes(sig);
      for (int index = 0; index < 4; index++)
      bytes[frame.sig_pos+SIG_CRC_SPAN+index] = crc[8*index+:8];
    end
    sum = ones_sum(l4_total(frame, bytes, 1'b0));
    value = ({frame.data[pos], frame.data[pos+1]} + 32'hFFFF - sum) % 32'hFFFF;
    frame.data[pos] = value[15:8];
    frame.data[pos+1] = value[7:0];
    zero_forced++;
  endfunction

  // The launch descriptor's checksum fields of a frame, by the rules of the
  // specification: the skip, the launch-time bytes in the segment and the
  // partial sum.
  function automatic void l4_fields(input frame_c frame);
    byte unsigned bytes[$];
    int o;
    int u;
    int c;
    if (frame.l4_kind == L4_NONE) return;
    o = frame.l3_pos;
    u = frame.l4_pos;
    c = frame.csum_pos;
    frame.csum_skip = (c + 1 > frame.len - 5) || sig_covers(frame, c, c + 1) ||
        (frame.l4_v6 ? sig_covers(frame, o + 8, o + 39) : sig_covers(frame, o + 12, o + 19)) ||
        sig_covers(frame, o + (frame.l4_v6 ? 6 : 9), o + (frame.l4_v6 ? 6 : 9)) ||
        (frame.l4_v6 ? sig_covers(frame, o + 4, o + 5) : sig_covers(frame, o + 2, o + 3)) ||
        ((frame.l4_kind == L4_UDP) && sig_covers(frame, u + 4, u + 5));
    if (frame.csum_skip) return;
    frame.csum_mask = '0;
    for (int index = 0; index < SIG_LAUNCH_BYTES; index++) begin
      int pos;
      pos = frame.sig_pos + ((index < SIG_STAMP_BYTES) ? index : index - SIG_STAMP_BYTES + SIG_CRC_SPAN);
      frame.csum_mask[index] = frame.sig_valid && (pos >= u) && (pos <= frame.len - 5);
    end
    frame.csum_odd = frame.sig_valid && (((frame.sig_pos - u) % 2) != 0);
    bytes = {};
    foreach (frame.data[index]) bytes.push_back(frame.data[index]);
    frame.csum_part = ones_sum(l4_total(frame, bytes, 1'b1));
  endfunction

  // The descriptor that the checksum accumulator pushes for a frame. Fields
  // that the frame does not use carry random values.
  function automatic launch_desc_t make_desc(input frame_c frame);
    launch_desc_t value;
    value = '0;
    value.sig_valid = frame.sig_valid;
    value.sig_pos = LEN_W'(frame.sig_pos);
    value.sig_crc_part = frame.sig_crc_part;
    value.csum_pos = LEN_W'($urandom);
    value.csum_part = 16'($urandom);
    value.csum_sig_mask = SIG_LAUNCH_BYTES'($urandom);
    value.csum_sig_odd = 1'($urandom);
    value.csum_skip = frame.csum_skip;
    if (l4_active(frame)) begin
      value.csum_kind = frame.l4_kind;
      value.csum_pos = LEN_W'(frame.csum_pos);
      value.csum_part = frame.csum_part;
      value.csum_sig_mask = frame.csum_mask;
      value.csum_sig_odd = frame.csum_odd;
    end
    return value;
  endfunction

  function automatic void generate_frame();
    frame_c frame;
    longint released;
    int sig_room;
    int split_pos;
    byte unsigned sig[$];

    frame = new();
    frame.len = pick_len();
    released = longint'(stime) + gen_lead;
    frame.key = (gen_key < released) ? released : gen_key;
    frame.gated = ($urandom_range(99) < gen_gate_pct) || (gen_freed > 0);
    if (frame.gated) begin
      frame.freed = (gen_freed > 0);
      frame.tod_key = frame.freed ?
          add_units(tod_of_pos(round_up8(frame.key)), 64'd1_000_000 << 32) : pick_tod_key(frame);
      gated_generated++;
      if (frame.freed) gen_freed--;
    end
    frame.start =
        model_place(frame, (model_ipg_q.size() != 0) ? model_ipg_q.pop_front() : int'(ipg));
    frame.exact = (gen_lead >= MIN_LEAD);
    frame.data = new[frame.len - FCS_BYTES];
    foreach (frame.data[index]) frame.data[index] = 8'($urandom);
    frame.fcs_err = (gen_gap_kind != 0) && ($urandom_range(99) < 10);
    frame.sig_valid = (gen_sig_pct >= 0) ?
        ($urandom_range(99) < gen_sig_pct) : (gen_gap_kind == 0) ? 1'b1 : ($urandom_range(99) < 80);
    frame.l4_kind = L4_NONE;
    if ($urandom_range(99) < gen_l4_pct) begin
      add_l4_header(frame);
    end
    sig_room = frame.len - FCS_BYTES - SIG_BYTES;
    frame.sig_pos = $urandom_range(sig_room, 0);
    if ($urandom_range(99) < 20) begin
      frame.sig_pos = ($urandom_range(99) < 50) ? 0 : sig_room;
    end
    // One signature byte in the last word
    split_pos = int'((64'd64 - ((frame.start + PREAMBLE_BYTES + SIG_BYTES - 1) % 32)) % 32);
    if (($urandom_range(99) < 25) && (split_pos <= sig_room)) begin
      split_pos = split_pos + 32 * $urandom_range((sig_room - split_pos) / 32, 0);
      frame.sig_pos = split_pos;
      split_sigs++;
    end
    if (frame.sig_valid) begin
      sig = {};
      for (int index = 0; index < SIG_CRC_SPAN; index++) begin
        sig.push_back((index < 8) ? 8'h00 : frame.data[frame.sig_pos+index]);
      end
      frame.sig_crc_part = crc_bytes(sig);
    end
    l4_fields(frame);
    if (l4_active(frame) && frame.exact && ($urandom_range(99) < gen_zero_pct)) begin
      force_zero_sum(frame);
      l4_fields(frame);
    end
    drive_q.push_back(frame);
    expect_q.push_back(frame);
    frames_generated++;

    if (gen_gap_kind == 0) begin
      gen_key = frame.key + PREAMBLE_BYTES + frame.len + 12;
    end else if (gen_gap_kind == 2) begin
      gen_key = frame.key + 1;
    end else begin
      case ($urandom_range(
          3
      ))
        0: gen_key = frame.key + $urandom_range(PREAMBLE_BYTES + frame.len, 1);
        1: gen_key = frame.key + PREAMBLE_BYTES + frame.len + $urandom_range(24, 0);
        2: gen_key = frame.key + PREAMBLE_BYTES + frame.len + $urandom_range(400, 0);
        default: gen_key = frame.key + PREAMBLE_BYTES + frame.len + $urandom_range(4000, 0);
      endcase
    end
    gen_left--;
  endfunction

  // DRIVER
  typedef struct {
    frame_c frame;
    longint due;
  } desc_wait_t;

  desc_wait_t desc_wait_q[$];  // descriptors of frames whose last beat was taken
  int desc_delay_max = 6;  // cycles from the last beat to the descriptor, beyond the first
  frame_c drive_frame = null;
  int drive_beat = 0;
  int ready_low_cycles = 0;
  int first_cycle_takes = 0;  // beats taken in the first cycle after a reset
  int reset_takes = 0;  // beats handed over in reset, dropped on both sides

  function automatic void present_beat();
    int beats;
    int nbytes;
    beats  = (drive_frame.len - FCS_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
    nbytes = drive_frame.len - FCS_BYTES - BEAT_BYTES * drive_beat;
    if (nbytes > BEAT_BYTES) begin
      nbytes = BEAT_BYTES;
    end
    beat.data <= '0;
    for (int index = 0; index < nbytes; index++) begin
      beat.data[8*index+:8] <= drive_frame.data[BEAT_BYTES*drive_beat+index];
    end
    beat.sop <= (drive_beat == 0);
    beat.eop <= (drive_beat == beats - 1);
    beat.nbytes <= 7'(nbytes);
    info <= '0;
    if (drive_beat == 0) begin
      info.desc.key <= stime_t'(drive_frame.key);
      info.desc.tod_gate <= drive_frame.gated;
      info.desc.tod_key <= drive_frame.gated ? tod_value(
          drive_frame.tod_key
      ) : tod_t'({$urandom, $urandom, $urandom});
      info.desc.len <= LEN_W'(drive_frame.len);
      info.fcs_err <= drive_frame.fcs_err;
      info.sig_valid <= drive_frame.sig_valid;
      info.sig_pos <= LEN_W'(drive_frame.sig_pos);
      info.sig_crc_part <= drive_frame.sig_crc_part;
    end
    beat_valid <= 1'b1;
  endfunction

  task automatic drive_step();
    int beats;
    if (!tx_rst_n && beat_valid && beat_ready) begin
      reset_takes++;
    end
    if (tx_rst_n && !rst_prev && beat_valid) begin
      if (beat_ready) begin
        first_cycle_takes++;
      end else begin
        fail("beat refused in the first cycle after reset");
      end
    end
    if (beat_valid && !beat_ready) begin
      ready_low_cycles++;
      return;
    end
    if (beat_valid && beat_ready && (drive_frame != null)) begin
      beats = (drive_frame.len - FCS_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
      drive_beat++;
      if (drive_beat == beats) begin
        desc_wait_q.push_back('{frame: drive_frame, due: cycle + $urandom_range(desc_delay_max)});
        drive_frame = null;
      end
    end
    if ((drive_frame == null) && (drive_q.size() != 0)) begin
      drive_frame = drive_q.pop_front();
      drive_beat  = 0;
    end
    if ((drive_frame != null) && ($urandom_range(99) >= valid_gap_pct)) begin
      present_beat();
    end else begin
      beat_valid <= 1'b0;
    end
  endtask

  // Launch descriptors follow their frames in order, one cycle or more after
  // the last beat, and the port carries random values between them.
  task automatic desc_step();
    if (tx_rst_n && (desc_wait_q.size() != 0) && (desc_wait_q[0].due <= cycle)) begin
      desc_valid <= 1'b1;
      desc <= make_desc(desc_wait_q[0].frame);
      void'(desc_wait_q.pop_front());
    end else begin
      desc_valid <= 1'b0;
      desc <= launch_desc_t'({$urandom, $urandom, $urandom, $urandom});
    end
  endtask

  // MONITOR
  typedef enum int {
    MON_IDLE,
    MON_PREAMBLE,
    MON_DATA
  } mon_state_e;

  mon_state_e mon_state = MON_IDLE;
  int mon_pre = 0;
  longint mon_start = 0;
  byte unsigned mon_bytes[$];
  bit expect_cut = 1'b0;
  bit [15:0] gate_pulses = '0;  // o_gate_launch of the last cycles, newest in bit 0
  int gated_sent = 0;
  int gate_pulse_count = 0;
  longint signed gate_late_max = 0;
  longint signed gate_late_nominal = 0;  // at the nominal increment
  int freed_sent = 0;
  int edge_seen[COL_N] = '{default: 0};  // edge keys one unit after the column before
  int cut_words = 0;
  longint phase_starts[$];
  // Checksum cases seen at the port
  int csum_frames = 0;
  int csum_next_word[COL_N] = '{default: 0};  // field in the word after the start word
  int csum_odd = 0;  // launch-time bytes summed swapped
  int csum_udp_ffff = 0;  // UDP sum 0xFFFF, sent as 0xFFFF
  int csum_tcp_zero = 0;  // TCP sum 0xFFFF, sent as 0x0000
  int csum_shared = 0;  // field in the word where the next frame starts
  int csum_both = 0;  // word with the end and the start of two corrected frames
  int skip_frames = 0;
  int skip_pulses = 0;
  longint last_field_word = -1;
  bit last_active = 1'b0;  // the frame checked last was corrected

  // Pseudo-header and segment of a frame as it left the port, summed by the
  // C model with the checksum field in place.
  function automatic bit [15:0] port_sum(input frame_c frame, input byte unsigned bytes[$]);
    byte unsigned stream[$];
    int unsigned sum;
    longint unsigned chunk;
    int count;
    int length;
    int first;
    int last;
    first = frame.l4_v6 ? frame.l3_pos + 8 : frame.l3_pos + 12;
    last  = frame.l4_v6 ? frame.l3_pos + 39 : frame.l3_pos + 19;
    for (int pos = first; pos <= last; pos++) stream.push_back(bytes[pos]);
    length = frame.len - FCS_BYTES - frame.l4_pos;
    stream.push_back(8'h00);
    stream.push_back(8'(l4_proto(frame)));
    stream.push_back(8'(length >> 8));
    stream.push_back(8'(length));
    for (int pos = frame.l4_pos; pos <= frame.len - 5; pos++) stream.push_back(bytes[pos]);
    sum   = 0;
    chunk = 0;
    count = 0;
    foreach (stream[index]) begin
      chunk[8*count+:8] = stream[index];
      count++;
      if (count == 8) begin
        sum   = tb_tx_sum16(sum, chunk, 8);
        chunk = 0;
        count = 0;
      end
    end
    if (count != 0) sum = tb_tx_sum16(sum, chunk, count);
    return 16'(tb_tx_fold16(sum));
  endfunction

  // Checksum checks and cases of a frame whose bytes matched
  function automatic void check_csum(input frame_c frame, input byte unsigned bytes[$]);
    longint field_word;
    bit [15:0] field;
    last_active = l4_active(frame);
    if (frame.csum_skip) skip_frames++;
    if (!l4_active(frame)) return;
    csum_frames++;
    if (port_sum(frame, bytes) != 16'hFFFF) begin
      fail($sformatf(
           "frame at %0d: transport sum %04h at the port", mon_start, port_sum(frame, bytes)));
    end
    field_word = (mon_start + PREAMBLE_BYTES + frame.csum_pos) / WORD_BYTES;
    if (field_word == mon_start / WORD_BYTES + 1) begin
      csum_next_word[(mon_start%WORD_BYTES)/COL_BYTES]++;
    end
    if ((frame.csum_mask != '0) && frame.csum_odd) csum_odd++;
    field = {bytes[frame.csum_pos], bytes[frame.csum_pos+1]};
    if ((frame.l4_kind == L4_UDP) && (field == 16'hFFFF) && (ones_sum(
            l4_total(frame, bytes, 1'b0)
        ) == 16'hFFFF)) begin
      csum_udp_ffff++;
    end
    if ((frame.l4_kind == L4_TCP) && (field == 16'h0000)) csum_tcp_zero++;
    last_field_word = field_word;
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check_frame();
    frame_c frame;
    byte unsigned bytes[$];
    if (expect_q.size() == 0) begin
      fail($sformatf("frame at %0d not expected", mon_start));
      return;
    end
    frame = expect_q.pop_front();
    phase_starts.push_back(mon_start);
    if (!frame.exact) begin
      // Data stored after the frame was due. The start only has to respect
      // the key and the shortest gap that the DIC allows.
      if ((mon_start - mon_last_end) < longint'(((ipg < PORT_IPG_MIN) ? PORT_IPG_MIN : ipg) -
                                                  DIC_MAX)) begin
        fail($sformatf(
             "frame at %0d follows the terminate at %0d too closely", mon_start, mon_last_end));
      end
      frame.start = mon_start;
    end
    mon_last_end = mon_start + PREAMBLE_BYTES + frame.len;
    if (mon_start != frame.start) begin
      fail($sformatf(
           "frame of %0d bytes (key %0d) started at %0d, model %0d",
           frame.len,
           frame.key,
           mon_start,
           frame.start
           ));
    end
    if (mon_start < frame.key) begin
      fail($sformatf("frame started at %0d before its key %0d", mon_start, frame.key));
    end
    if (frame.gated) begin
      mtime_t at;
      longint signed late;
      at   = tod_of_pos(mon_start);
      late = time_diff(at, frame.tod_key);
      gated_sent++;
      if (frame.freed) begin
        freed_sent++;
      end else if (late < 0) begin
        fail($sformatf(
             "gated frame at %0d started %0d fraction units before its time-of-day key",
             mon_start,
             -late
             ));
      end
      if (frame.gate_held && (mon_start == frame.start)) begin
        // The step into column 0 is the rest of the increment, up to three
        // fraction units more than a quarter.
        if (late >= time_diff(at, tod_of_pos(mon_start - COL_BYTES))) begin
          fail($sformatf(
               "gated frame at %0d started %0d units after its key, a column late", mon_start, late
               ));
        end
        if (late > gate_late_max) gate_late_max = late;
        if (segment_of(mon_start / WORD_BYTES).inc == INC_NOMINAL) begin
          if (late > gate_late_nominal) gate_late_nominal = late;
          if (frame.edge_phase == 1) edge_seen[(mon_start%WORD_BYTES)/COL_BYTES]++;
        end
      end
    end
    expected_bytes(frame, bytes);
    if (mon_bytes.size() != bytes.size()) begin
      fail($sformatf(
           "frame at %0d has %0d bytes, expected %0d", mon_start, mon_bytes.size(), bytes.size()));
      return;
    end
    foreach (bytes[index]) begin
      if (mon_bytes[index] != bytes[index]) begin
        fail($sformatf(
             "frame at %0d (len %0d, sig %0d at %0d, checksum %s at %0d) byte %0d is %02h, expected %02h",
             mon_start,
             frame.len,
             frame.sig_valid,
             frame.sig_pos,
             l4_active(
                 frame
             ) ? frame.l4_kind.name() : "none",
             frame.csum_pos,
             index,
             mon_bytes[index],
             bytes[index]
             ));
        frames_sent++;
        return;
      end
    end
    check_csum(frame, mon_bytes);
    frames_sent++;
  endfunction

  task automatic monitor_step();
    byte unsigned value;
    bit control;
    bit saw_start;
    bit term_here;

    // Reset words
    if (!rst_prev) begin
      for (int lane = 0; lane < WORD_BYTES; lane++) begin
        value = mii_data[8*lane+:8];
        if (!mii_ctrl[lane] || (value != ((rst_prev2 && expect_cut) ? CC_ERROR : CC_IDLE))) begin
          fail($sformatf(
               "lane %0d is %0b/%02h in reset, cut %0b",
               lane,
               mii_ctrl[lane],
               value,
               expect_cut && rst_prev2
               ));
          break;
        end
      end
      if (rst_prev2 && expect_cut) begin
        cut_words++;
      end
      if (evt.valid) begin
        fail("event in reset");
      end
      if (csum_skip) begin
        fail("checksum skip pulse in reset");
      end
      mon_state   = MON_IDLE;
      gate_pulses = '0;
      return;
    end
    gate_pulses = {gate_pulses[14:0], gate_launch};
    if (gate_launch) gate_pulse_count++;

    saw_start = 1'b0;
    term_here = 1'b0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      value   = mii_data[8*lane+:8];
      control = mii_ctrl[lane];
      case (mon_state)
        MON_IDLE: begin
          if (control && (value == CC_START)) begin
            if ((lane % COL_BYTES) != 0) begin
              fail($sformatf("start in lane %0d", lane));
            end
            mon_state = MON_PREAMBLE;
            mon_pre   = 0;
            mon_start = longint'(stime) + lane;
            mon_bytes = {};
            saw_start = 1'b1;
            if (last_field_word == mon_start / WORD_BYTES) csum_shared++;
            if (term_here && last_active && (expect_q.size() != 0) && l4_active(expect_q[0])) begin
              csum_both++;
            end
            if (gate_pulses[GATE_PULSE_LEAD] != ((expect_q.size() != 0) && expect_q[0].gated)) begin
              fail($sformatf(
                   "gate pulse %0b %0d cycles before a start",
                   gate_pulses[GATE_PULSE_LEAD],
                   GATE_PULSE_LEAD
                   ));
            end
            gate_pulses[GATE_PULSE_LEAD] = 1'b0;
          end else if (!control || (value != CC_IDLE)) begin
            fail($sformatf("lane %0d is %0b/%02h between frames", lane, control, value));
          end
        end
        MON_PREAMBLE: begin
          if (control || (value != ((mon_pre == 6) ? SFD_BYTE : PREAMBLE_BYTE))) begin
            fail($sformatf("preamble byte %0d is %0b/%02h", mon_pre, control, value));
          end
          mon_pre++;
          if (mon_pre == 7) begin
            mon_state = MON_DATA;
          end
        end
        default: begin
          if (!control) begin
            mon_bytes.push_back(value);
          end else if (value == CC_TERM) begin
            check_frame();
            mon_state = MON_IDLE;
            term_here = 1'b1;
          end else begin
            fail($sformatf("control %02h inside a frame", value));
            mon_state = MON_IDLE;
          end
        end
      endcase
    end

    if (gate_pulses[GATE_PULSE_LEAD]) begin
      fail($sformatf("gate pulse %0d cycles before a word without a start", GATE_PULSE_LEAD));
      gate_pulses[GATE_PULSE_LEAD] = 1'b0;
    end

    if (evt.valid != saw_start) begin
      fail($sformatf("event %0b with start %0b", evt.valid, saw_start));
    end else if (evt.valid) begin
      if ((expect_q.size() == 0) || (int'(evt.len) != expect_q[0].len) ||
          (evt.fcs_err != expect_q[0].fcs_err)) begin
        fail("event does not match the starting frame");
      end
    end
    if (csum_skip != (evt.valid && (expect_q.size() != 0) && expect_q[0].csum_skip)) begin
      fail($sformatf("checksum skip pulse %0b with start %0b", csum_skip, evt.valid));
    end
    if (csum_skip) skip_pulses++;
  endtask

  // RESET OF THE TRANSMIT PATH
  task automatic reset_step();
    if (!tx_rst_n && rst_prev) begin
      expect_cut = (mon_state != MON_IDLE);
      drive_q.delete();
      expect_q.delete();
      desc_wait_q.delete();
      drive_frame = null;
      beat_valid <= 1'b0;
      desc_valid <= 1'b0;
      gen_left   = 0;
      model_prev = 1'b0;
      model_dic  = 0;
      gen_freed  = 0;
    end
  endtask

  // CLOCKED TESTBENCH
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (blk_rst_n) begin
      monitor_step();
      reset_step();
      while ((gen_left > 0) && (gen_key <= longint'(stime) + gen_lookahead)) begin
        generate_frame();
      end
      drive_step();
      desc_step();
    end
    // The freed count follows the gate pulses outside a freed phase, as the
    // scheduler keeps it, and restarts with the transmit path.
    if (!tx_rst_n) begin
      gated_launched = 0;
      free_until = 0;
    end else if (gate_launch) begin
      gated_launched++;
    end
    gate_free <= GATE_NUM_W'((free_until > gated_launched) ? free_until : gated_launched);
    rst_prev2 <= rst_prev;
    rst_prev  <= tx_rst_n;
    stime     <= blk_rst_n ? stime + stime_t'(WORD_BYTES) : stime_t'(WORD_BYTES);
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // SEQUENCE
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // The drain times out only when no frame has come out for a while.
  task automatic drain(input string name);
    int waited;
    int seen;
    waited = 0;
    seen   = frames_sent;
    while ((gen_left != 0) || (expect_q.size() != 0)) begin
      @(posedge clk);
      waited++;
      if (frames_sent != seen) begin
        waited = 0;
        seen   = frames_sent;
      end
      if (waited > DRAIN_CYCLES) begin
        $fatal(1, "%s: %0d frames outstanding, none sent for %0d cycles", name, expect_q.size(),
               waited);
      end
    end
    wait_cycles(4);
  endtask

  task automatic start_phase(input int frames, input len_kind_e kind, input int gap_kind,
                             input int valid_gap, input longint lookahead,
                             input longint lead = MIN_LEAD);
    @(negedge clk);
    // After a phase of late frames the model restarts. Every new key lies far
    // beyond the last terminate, so the result is the same.
    if (gen_lead < MIN_LEAD) begin
      model_prev = 1'b0;
      model_dic  = 0;
    end
    gen_lead      = lead;
    gen_len_kind  = kind;
    gen_gap_kind  = gap_kind;
    valid_gap_pct = valid_gap;
    gen_lookahead = lookahead;
    gen_key       = round_up8(longint'(stime) + lead);
    phase_starts.delete();
    phase_first_frame = frames_generated;
    gen_left = frames;
  endtask

  localparam int RESET_SWEEP = 24;  // offsets past the launch-to-port latency

  initial begin
    int short_ipgs[5];
    int ipg_steps[6];
    int cut_mid;
    int sent_before;
    longint pattern[6];
    longint base;
    longint span;

    longint unsigned increments[6];

    pattern = '{0, 88, 168, 256, 336, 424};
    short_ipgs = '{8, 3, 12, 9, 15};
    ipg_steps = '{40, 8, 3, 25, 255, 12};
    // Nominal, 20 ppm and 1000 ppm either way, and three far from nominal
    increments = '{
        INC_NOMINAL,
        INC_NOMINAL - INC_NOMINAL / 50_000,
        INC_NOMINAL - INC_NOMINAL / 1000,
        INC_NOMINAL + INC_NOMINAL / 1000,
        64'd10_737_418_240,  // 2.5 ns
        64'd33_930_241_229  // 7.9 ns
    };
    segments.push_back('{from_word: 0, time_: '{sec: BASE_SEC, nf: BASE_NS << 32},
                       inc: INC_NOMINAL});
    wait_cycles(3);
    @(negedge clk);
    blk_rst_n = 1'b1;
    wait_cycles(5);

    // Line rate, 64-byte frames at the 12-byte gap
    start_phase(LINE_FRAMES, LEN_SHORT, 0, 0, LOOKAHEAD_BYTES);
    drain("line rate");
    base = phase_starts[0];
    for (int index = 0; index < 6; index++) begin
      if (phase_starts[index] - base != pattern[index]) begin
        fail($sformatf(
             "line-rate start %0d at %0d, expected %0d",
             index,
             phase_starts[index] - base,
             pattern[index]
             ));
      end
    end
    span = phase_starts[LINE_FRAMES-1] - base;
    if (span != longint'(84) * (LINE_FRAMES - 1) + 4) begin
      fail($sformatf("line rate: %0d frames spanned %0d bytes", LINE_FRAMES, span));
    end
    $display("line rate: %0d frames, starts span %0d bytes (84 per frame)", LINE_FRAMES, span);

    // Random lengths, keys and input gaps
    start_phase(RANDOM_FRAMES, LEN_MIX, 1, 30, LOOKAHEAD_BYTES);
    drain("random");

    // Port gaps other than the default
    @(negedge clk);
    ipg = 8'd8;
    start_phase(300, LEN_MIX, 1, 10, LOOKAHEAD_BYTES);
    drain("gap 8");
    @(negedge clk);
    ipg = 8'd3;
    start_phase(300, LEN_SHORT, 1, 10, LOOKAHEAD_BYTES);
    drain("gap 3");
    @(negedge clk);
    ipg = 8'd21;
    start_phase(300, LEN_MIX, 1, 10, LOOKAHEAD_BYTES);
    drain("gap 21");
    @(negedge clk);
    ipg = 8'd12;

    // Frames stored after they are due
    start_phase(400, LEN_MIX, 1, 40, LOOKAHEAD_BYTES, 0);
    drain("late frames");
    start_phase(400, LEN_SHORT, 1, 0, LOOKAHEAD_BYTES, 0);
    drain("late short frames");

    // Deep lookahead fills the FIFO
    start_phase(400, LEN_MIX, 1, 0, 64'd200_000);
    drain("full FIFO");

    // Transport checksums over random stacks and lengths, then short frames
    // at line rate so that two frames share a word, then sums of 0xFFFF
    gen_l4_pct = 100;
    start_phase(3000, LEN_HEADERS, 1, 10, LOOKAHEAD_BYTES);
    drain("checksums, short frames");
    start_phase(1500, LEN_MIX, 1, 10, LOOKAHEAD_BYTES);
    drain("checksums, mixed lengths");
    gen_sig_pct = 50;
    start_phase(4000, LEN_HEADERS, 0, 0, LOOKAHEAD_BYTES);
    drain("checksums at line rate");
    gen_zero_pct = 100;
    start_phase(600, LEN_HEADERS, 1, 0, LOOKAHEAD_BYTES);
    drain("checksums with a sum of 0xFFFF");
    $display("checksum sums forced to 0xFFFF: %0d", zero_forced);
    gen_zero_pct = 0;
    gen_sig_pct  = -1;
    gen_l4_pct   = 0;

    // A frame of 9,216 bytes behind as many 64-byte frames as the encoder
    // holds is stored whole before it is due, at the 12-byte gap and back to
    // back at the 8-byte gap
    start_phase(3 * (LAUNCH_DESC_N + 1), LEN_JUMBO_BEHIND, 0, 0, LOOKAHEAD_BYTES);
    drain("9,216 bytes behind 64-byte frames");
    @(negedge clk);
    ipg = 8'd8;
    start_phase(3 * (LAUNCH_DESC_N + 1), LEN_JUMBO_BEHIND, 2, 0, LOOKAHEAD_BYTES);
    drain("9,216 bytes behind 64-byte frames at the 8-byte gap");
    @(negedge clk);
    ipg = 8'd12;

    // Frames of 64 to 69 bytes in turn, each key one byte after the one
    // before, so that every start is set by the port rule at the shortest gap
    foreach (short_ipgs[index]) begin
      @(negedge clk);
      ipg = 8'(short_ipgs[index]);
      start_phase(600, LEN_RAMP, 2, 0, LOOKAHEAD_BYTES);
      drain($sformatf("64 to 69 bytes at gap %0d", short_ipgs[index]));
    end
    @(negedge clk);
    ipg = 8'd12;

    // PORT_IPG written while a frame of the largest size is on the wire. The
    // frame behind it is keyed inside it, starts more than 32 cycles after
    // the write and takes the new gap.
    foreach (ipg_steps[index]) begin
      @(negedge clk);
      model_ipg_q = {int'(ipg), ipg_steps[index]};
      start_phase(2, LEN_LONG_SHORT, 2, 0, LOOKAHEAD_BYTES);
      do begin
        @(posedge clk);
      end while (!evt.valid);
      repeat (40) @(posedge clk);
      @(negedge clk);
      ipg = 8'(ipg_steps[index]);
      drain($sformatf("gap written to %0d during a long frame", ipg_steps[index]));
    end
    @(negedge clk);
    ipg = 8'd12;

    // Frames gated on the time of day: each kind of key alone, then mixed
    gen_gate_pct = 100;
    for (int kind = 0; kind < 5; kind++) begin
      gen_gate_kind = kind;
      start_phase(250, LEN_MIX, 1, 0, LOOKAHEAD_BYTES);
      drain($sformatf("gated frames, time-of-day key kind %0d", kind));
    end
    gen_gate_kind = -1;
    start_phase(600, LEN_MIX, 1, 5, LOOKAHEAD_BYTES);
    drain("gated frames, random keys");
    gen_gate_pct = 40;
    start_phase(600, LEN_MIX, 1, 5, LOOKAHEAD_BYTES);
    drain("gated and plain frames");

    // Gated 64-byte frames at line rate, each time-of-day key on its
    // schedule-time column, keep the 84-byte pattern
    gen_gate_pct  = 100;
    gen_gate_kind = 1;
    start_phase(3000, LEN_SHORT, 0, 0, LOOKAHEAD_BYTES);
    drain("gated line rate");
    span = phase_starts[2999] - phase_starts[0];
    if (span != longint'(84) * 2999 + 4) begin
      fail($sformatf("gated line rate: 3000 frames spanned %0d bytes", span));
    end
    gen_gate_kind = -1;

    // At the reset increment, keys one to four units after the time of the
    // column before, in every column, give the largest lateness
    gen_gate_kind = 5;
    start_phase(1200, LEN_SHORT, 1, 0, LOOKAHEAD_BYTES);
    drain("gated frames keyed at column edges");
    gen_gate_kind = -1;
    $display("largest lateness at the reset increment %0d fraction units (%0d fs), edge keys %p",
             gate_late_nominal, (gate_late_nominal * 1_000_000) >>> 32, edge_seen);
    if (gate_late_nominal > LATE_BOUND) begin
      fail($sformatf(
           "lateness %0d fraction units at the reset increment, bound %0d",
           gate_late_nominal,
           LATE_BOUND
           ));
    end
    foreach (edge_seen[col]) begin
      if (edge_seen[col] == 0) fail($sformatf("no edge key held into column %0d", col));
    end

    // Gated frames freed from the gate start at their schedule-time key,
    // and the gated frames behind them wait for the time of day again
    gen_gate_pct = 50;
    free_until = gated_launched + 30;
    gen_freed = 30;
    start_phase(120, LEN_MIX, 1, 5, LOOKAHEAD_BYTES);
    drain("freed gated frames");
    $display("freed gated frames %0d sent at their schedule-time key", freed_sent);
    if (freed_sent != 30) fail($sformatf("%0d freed frames sent, expected 30", freed_sent));
    gen_gate_pct = 100;

    // A seconds rollover under each increment, with gate views also shown in
    // the second before
    gate_unwrap_pct = 50;
    foreach (increments[index]) begin
      @(negedge clk);
      new_segment(increments[index], 7 + index, (64'd999_995_000 << 32) + 64'($urandom));
      start_phase(400, LEN_MIX, 1, 5, LOOKAHEAD_BYTES);
      drain($sformatf("gated frames across a second, increment %0d", increments[index]));
    end
    @(negedge clk);
    new_segment(INC_NOMINAL, 32'hFFFF_FFFF, (64'd999_995_000 << 32) + 64'($urandom));
    start_phase(400, LEN_MIX, 1, 5, LOOKAHEAD_BYTES);
    drain("gated frames across the wrap of the seconds");
    gen_gate_pct = 30;

    // Reset in the middle of a frame, then traffic from the first cycle after
    gen_l4_pct   = 50;
    for (int round = 0; round < 3; round++) begin
      start_phase(200, LEN_MIX, 1, 20, LOOKAHEAD_BYTES);
      do begin
        @(negedge clk);
      end while ((mon_state != MON_DATA) || (mon_bytes.size() < 100 * (round + 1)) ||
                 (expect_q.size() == 0) || (expect_q[0].len - mon_bytes.size() < 64));
      tx_reset = 1'b1;
      wait_cycles(2 + round);
      start_phase(150, LEN_MIX, 1, 20, LOOKAHEAD_BYTES);
      wait_cycles(1);
      @(negedge clk);
      tx_reset = 1'b0;
      drain("after reset");
    end

    // Reset at every offset from a launch decision, so that it meets the
    // frame in each stage of the pipeline, at the port and after it
    cut_mid = cut_words;
    for (int offset = 0; offset < RESET_SWEEP; offset++) begin
      start_phase(40, LEN_MIX, 1, 0, LOOKAHEAD_BYTES);
      sent_before = frames_sent;
      do begin
        @(posedge clk);
      end while ((frames_sent < sent_before + 2) || !u_dut.u_launch.o_info_pop);
      repeat (offset) @(posedge clk);
      @(negedge clk);
      tx_reset = 1'b1;
      wait_cycles(2);
      start_phase(30, LEN_MIX, 1, 0, LOOKAHEAD_BYTES);
      wait_cycles(1);
      @(negedge clk);
      tx_reset = 1'b0;
      drain($sformatf("reset %0d cycles after a launch", offset));
    end
    $display("reset sweep: %0d of %0d resets cut a frame at the port", cut_words - cut_mid,
             RESET_SWEEP);
    if ((cut_words - cut_mid == 0) || (cut_words - cut_mid == RESET_SWEEP)) begin
      fail("the reset sweep did not meet both an open and a closed port");
    end

    // Summary
    $display("corrected frames %0d; field in the word after the start by column %p", csum_frames,
             csum_next_word);
    $display("odd signatures %0d; UDP 0xFFFF %0d; TCP 0x0000 %0d; field in a shared word %0d",
             csum_odd, csum_udp_ffff, csum_tcp_zero, csum_shared);
    $display("two corrected frames in one word %0d; skipped frames %0d, skip pulses %0d",
             csum_both, skip_frames, skip_pulses);
    foreach (csum_next_word[col]) begin
      if (csum_next_word[col] == 0)
        fail($sformatf("no field in the word after a start in column %0d", col));
    end
    if ((csum_odd == 0) || (csum_udp_ffff == 0) || (csum_tcp_zero == 0) ||
        (csum_shared == 0) || (csum_both == 0) || (skip_frames == 0) || (skip_pulses == 0)) begin
      fail("a checksum case was not reached");
    end
    if (cut_mid != 3) begin
      fail($sformatf("%0d error words at reset, expected 3", cut_mid));
    end
    if (inside_keys == 0) begin
      fail("no key fell inside the previous frame");
    end
    if (ready_low_cycles == 0) begin
      fail("the FIFO never applied backpressure");
    end
    if (first_cycle_takes == 0) begin
      fail("no beat was offered in the first cycle after a reset");
    end
    if (split_sigs == 0) begin
      fail("no signature ended in lane 0 of a word");
    end
    $display("frames %0d generated, %0d checked; keys inside previous frame %0d", frames_generated,
             frames_sent, inside_keys);
    $display("starts held by the key %0d; split signatures %0d; ready low %0d cycles", late_keys,
             split_sigs, ready_low_cycles);
    $display("beats handed over in reset %0d", reset_takes);
    $display("gated frames %0d sent, %0d gate pulses, %0d held by the time-of-day key", gated_sent,
             gate_pulse_count, gate_held);
    $display("largest lateness %0d ps; at the nominal increment %0d fraction units, Q being %0d",
             (gate_late_max * 1000) >>> 32, gate_late_nominal, INC_NOMINAL >> 2);
    $display("time-of-day keys on a column time %0d, inside the previous frame %0d",
             gate_exact_keys, gate_inside);
    $display("gate views in the second before %0d", gate_views_unwrapped);
    if ((gate_held == 0) || (gate_exact_keys == 0) || (gate_inside == 0) ||
        (gate_views_unwrapped == 0) || (gated_sent == 0)) begin
      fail("a time-of-day gate case was not reached");
    end
    if (errors != 0) begin
      $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    end
    $display("RESULT: PASS");
    $finish;
  end

endmodule
