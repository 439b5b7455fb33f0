// Unit testbench of the transmit MII encoder against a port-rule model.
module tb_tx_enc;
  import vt_pkg::*;

  import "DPI-C" function int unsigned tb_tx_crc32(
    input int unsigned crc,
    input longint unsigned data,
    input int nbytes
  );

  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int DRAIN_CYCLES = 20_000;
  localparam longint BASE_PS = 64'd5_999_990_000_000;  // 5 s + 999,990,000 ns
  localparam longint PS_PER_BYTE = 80;
  localparam longint MIN_LEAD = 8192;  // bytes from release to key
  localparam int LINE_FRAMES = 100_000;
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

  vt_tx_enc u_dut (
      .i_clk       (clk),
      .i_rst_n     (tx_rst_n),
      .i_beat_valid(beat_valid),
      .i_beat      (beat),
      .i_info      (info),
      .o_beat_ready(beat_ready),
      .i_stime     (stime),
      .i_col_ts    (col_ts),
      .i_ipg       (ipg),
      .o_mii_data  (mii_data),
      .o_mii_ctrl  (mii_ctrl),
      .o_evt       (evt),
      .o_gate_launch()
  );

  // TIME MODEL
  // The time of wire byte p is BASE_PS + 80 ps * p, so a seconds rollover
  // falls early in the run.
  function automatic ts_t ts_of_pos(input longint pos);
    longint total_ns;
    ts_t ts;
    total_ns = (BASE_PS + pos * PS_PER_BYTE + 500) / 1000;
    ts.sec = 32'(total_ns / 1_000_000_000);
    ts.ns = 32'(total_ns % 1_000_000_000);
    return ts;
  endfunction

  always_comb begin
    for (int col = 0; col < COL_N; col++) begin
      col_ts[col] = ts_of_pos(longint'(stime) + WORD_BYTES * TX_STAMP_LEAD + COL_BYTES * col);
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

  // Expected wire bytes of a frame, FCS included.
  function automatic void expected_bytes(input frame_c frame, output byte unsigned bytes[$]);
    byte unsigned sig[$];
    ts_t ts;
    bit [31:0] crc;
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

  function automatic longint round_up8(input longint value);
    return ((value + 7) / 8) * 8;
  endfunction

  function automatic longint model_place(input longint key, input int len, input int port_ipg);
    longint cand;
    longint place;
    int gap_frac;
    int ipg_eff;
    ipg_eff = (port_ipg < PORT_IPG_MIN) ? PORT_IPG_MIN : port_ipg;
    if (!model_prev) begin
      place = round_up8(key);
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
    LEN_LONG_SHORT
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
    frame.start = model_place(frame.key, frame.len,
                              (model_ipg_q.size() != 0) ? model_ipg_q.pop_front() : int'(ipg));
    frame.exact = (gen_lead >= MIN_LEAD);
    frame.data = new[frame.len - FCS_BYTES];
    foreach (frame.data[index]) frame.data[index] = 8'($urandom);
    frame.fcs_err = (gen_gap_kind != 0) && ($urandom_range(99) < 10);
    frame.sig_valid = (gen_gap_kind == 0) ? 1'b1 : ($urandom_range(99) < 80);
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
  frame_c drive_frame = null;
  int drive_beat = 0;
  int ready_low_cycles = 0;
  int first_cycle_takes = 0;  // beats taken in the first cycle after a reset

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
    if (!tx_rst_n && beat_ready) begin
      fail("beat ready during reset");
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
  int cut_words = 0;
  longint phase_starts[$];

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
    expected_bytes(frame, bytes);
    if (mon_bytes.size() != bytes.size()) begin
      fail($sformatf(
           "frame at %0d has %0d bytes, expected %0d", mon_start, mon_bytes.size(), bytes.size()));
      return;
    end
    foreach (bytes[index]) begin
      if (mon_bytes[index] != bytes[index]) begin
        fail($sformatf(
             "frame at %0d (len %0d, sig %0d at %0d) byte %0d is %02h, expected %02h",
             mon_start,
             frame.len,
             frame.sig_valid,
             frame.sig_pos,
             index,
             mon_bytes[index],
             bytes[index]
             ));
        break;
      end
    end
    frames_sent++;
  endfunction

  task automatic monitor_step();
    byte unsigned value;
    bit control;
    bit saw_start;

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
      mon_state = MON_IDLE;
      return;
    end

    saw_start = 1'b0;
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
          end else begin
            fail($sformatf("control %02h inside a frame", value));
            mon_state = MON_IDLE;
          end
        end
      endcase
    end

    if (evt.valid != saw_start) begin
      fail($sformatf("event %0b with start %0b", evt.valid, saw_start));
    end else if (evt.valid) begin
      if ((expect_q.size() == 0) || (int'(evt.len) != expect_q[0].len) ||
          (evt.fcs_err != expect_q[0].fcs_err)) begin
        fail("event does not match the starting frame");
      end
    end
  endtask

  // RESET OF THE TRANSMIT PATH
  task automatic reset_step();
    if (!tx_rst_n && rst_prev) begin
      expect_cut = (mon_state != MON_IDLE);
      drive_q.delete();
      expect_q.delete();
      drive_frame = null;
      beat_valid <= 1'b0;
      gen_left   = 0;
      model_prev = 1'b0;
      model_dic  = 0;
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
    end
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

    pattern = '{0, 88, 168, 256, 336, 424};
    short_ipgs = '{8, 3, 12, 9, 15};
    ipg_steps = '{40, 8, 3, 25, 255, 12};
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

    // Reset in the middle of a frame, then traffic from the first cycle after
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
    if (errors != 0) begin
      $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    end
    $display("RESULT: PASS");
    $finish;
  end

endmodule
