// Testbench of the transport checksum accumulator.

module tb_csum;

  import vt_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  // FRAME MODEL
  class frame_t;
    int                  len;
    byte unsigned        data         [];  // bytes 0 to L - 5 as built, launch bytes zero
    l4_info_t            l4;
    bit                  sig_valid;
    int                  sig_pos;
    bit           [31:0] sig_crc_part;
  endclass

  typedef struct {
    l4_kind_e  kind;
    bit        skip;
    int        field;
    bit [15:0] part;
  } expect_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // DUT
  logic         beat_valid = 1'b0;
  logic         beat_ready = 1'b1;
  beat_t        beat = '0;
  frame_info_t  info = '0;
  logic         desc_valid;
  launch_desc_t desc;

  vt_csum u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(beat_valid),
      .i_beat_ready(beat_ready),
      .i_beat      (beat),
      .i_info      (info),
      .o_desc_valid(desc_valid),
      .o_desc      (desc)
  );

  // COUNTS
  int errors = 0;
  int frames_checked = 0;
  int corrected = 0;
  int skipped = 0;
  int past_end = 0;
  int udp_ones = 0;
  int tcp_zero = 0;
  int odd_sigs = 0;
  int straddles = 0;
  int second_beat_fields = 0;
  int stalls = 0;
  int ready_pct = 100;
  frame_t sent_q[$];

  // ENCODER READY
  // A beat counts only in a cycle with both valid and ready, and waits
  // unchanged while ready is low.
  always @(posedge clk) begin
    beat_ready <= ($urandom % 100) < ready_pct;
    if (beat_valid && !beat_ready) begin
      stalls++;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int urange(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // SPECIFICATION ARITHMETIC
  // One's-complement sum: 0 only for an integer sum of 0, otherwise 1 to
  // 0xFFFF modulo 0xFFFF.
  function automatic bit [15:0] ones_sum(input longint unsigned total);
    if (total == 0) begin
      return 16'h0000;
    end
    return 16'(((total - 1) % 64'hFFFF) + 1);
  endfunction

  function automatic bit [15:0] word_at(const ref byte unsigned data[], input int first,
                                        input int limit);
    bit [7:0] high;
    bit [7:0] low;
    high = (first < limit) ? data[first] : 8'h00;
    low  = (first + 1 < limit) ? data[first+1] : 8'h00;
    return {high, low};
  endfunction

  // Transport header positions as the specification defines them.
  function automatic int field_of(input frame_t f);
    return int'(f.l4.l4_pos) + ((f.l4.kind == L4_UDP) ? 6 : 16);
  endfunction

  // Bytes that a signature must not cover for the sum to be corrected.
  function automatic bit guarded(input frame_t f, input int pos);
    int o;
    int u;
    int c;
    o = int'(f.l4.l3_pos);
    u = int'(f.l4.l4_pos);
    c = field_of(f);
    if (pos == c || pos == c + 1) return 1'b1;
    if (!f.l4.v6) begin
      if (pos >= o + 12 && pos < o + 20) return 1'b1;
      if (pos == o + 9 || pos == o + 2 || pos == o + 3) return 1'b1;
    end else begin
      if (pos >= o + 8 && pos < o + 40) return 1'b1;
      if (pos == o + 6 || pos == o + 4 || pos == o + 5) return 1'b1;
    end
    return (f.l4.kind == L4_UDP) && (pos == u + 4 || pos == u + 5);
  endfunction

  function automatic bit is_skipped(input frame_t f);
    if (f.l4.kind == L4_NONE) return 1'b0;
    if (field_of(f) + 1 > f.len - 5) return 1'b1;
    if (f.sig_valid) begin
      for (int index = 0; index < SIG_BYTES; index++) begin
        if (guarded(f, f.sig_pos + index)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The checksum of the frame as sent, from its pseudo-header and segment.
  function automatic bit [15:0] checksum_direct(input frame_t f, const ref byte unsigned sent[]);
    longint unsigned total;
    int o;
    int u;
    int c;
    int body;
    bit [15:0] result;
    o = int'(f.l4.l3_pos);
    u = int'(f.l4.l4_pos);
    c = field_of(f);
    body = f.len - 4;
    total = (f.l4.kind == L4_UDP) ? 17 : 6;
    total += longint'(body - u);
    for (int pos = f.l4.v6 ? o + 8 : o + 12; pos < (f.l4.v6 ? o + 40 : o + 20); pos += 2) begin
      total += word_at(sent, pos, body);
    end
    for (int pos = u; pos < body; pos += 2) begin
      if (pos != c) begin
        total += word_at(sent, pos, body);
      end
    end
    result = ~ones_sum(total);
    if (f.l4.kind == L4_UDP && result == 16'h0000) begin
      result = 16'hFFFF;
    end
    return result;
  endfunction

  // The launch step that the descriptor asks of the encoder.
  function automatic bit [15:0] checksum_at_launch(input launch_desc_t d,
                                                   const ref byte unsigned sig[]);
    longint unsigned total;
    bit [15:0] launch;
    bit [15:0] result;
    byte unsigned picked[20];
    for (int index = 0; index < 20; index++) begin
      picked[index] = 8'h00;
    end
    for (int index = 0; index < SIG_LAUNCH_BYTES; index++) begin
      int sig_byte;
      sig_byte = (index < 8) ? index : 16 + index - 8;
      if (d.csum_sig_mask[index]) begin
        picked[sig_byte] = sig[sig_byte];
      end
    end
    total = 0;
    for (int index = 0; index < 20; index += 2) begin
      total += {picked[index], picked[index+1]};
    end
    launch = ones_sum(total);
    if (d.csum_sig_odd) begin
      launch = {launch[7:0], launch[15:8]};
    end
    result = ~ones_sum(longint'(d.csum_part) + longint'(launch));
    if (d.csum_kind == L4_UDP && result == 16'h0000) begin
      result = 16'hFFFF;
    end
    return result;
  endfunction

  function automatic bit [15:0] part_expected(input frame_t f);
    longint unsigned total;
    int o;
    int u;
    int c;
    int body;
    o = int'(f.l4.l3_pos);
    u = int'(f.l4.l4_pos);
    c = field_of(f);
    body = f.len - 4;
    total = ((f.l4.kind == L4_UDP) ? 17 : 6) + longint'(body - u);
    for (int pos = f.l4.v6 ? o + 8 : o + 12; pos < (f.l4.v6 ? o + 40 : o + 20); pos += 2) begin
      total += word_at(f.data, pos, body);
    end
    for (int pos = u; pos < body; pos += 2) begin
      if (pos != c) begin
        total += word_at(f.data, pos, body);
      end
    end
    return ones_sum(total);
  endfunction

  // FRAME SOURCE
  function automatic frame_t random_frame(input int shape);
    frame_t f;
    int tags;
    int ihl;
    int body;
    f = new();
    tags = urange(0, 2);
    f.l4.v6 = 1'($urandom % 2);
    f.l4.l3_pos = HDR_POS_W'(14 + 4 * tags);
    if ($urandom % 8 == 0) begin
      f.l4.l3_pos = HDR_POS_W'(2 * urange(0, 22));
    end
    ihl = ($urandom % 4 == 0) ? urange(6, 15) : 5;
    f.l4.l4_pos = f.l4.l3_pos + HDR_POS_W'(f.l4.v6 ? 40 : 4 * ihl);
    case ($urandom % 8)
      0: f.l4.kind = L4_NONE;
      1, 2, 3: f.l4.kind = L4_TCP;
      default: f.l4.kind = L4_UDP;
    endcase
    case (shape)
      1: f.len = urange(64, 110);
      default begin
        case ($urandom % 6)
          0, 1: f.len = urange(64, 140);
          2: f.len = urange(140, 600);
          3: f.len = urange(600, 9216);
          4: f.len = 9216 - urange(0, 3);
          default: f.len = 64 * urange(2, 10) + urange(-2, 5);
        endcase
      end
    endcase
    body   = f.len - 4;
    f.data = new[body];
    foreach (f.data[index]) begin
      f.data[index] = $urandom;
    end
    // Long runs of 0xFF and of zeros push the sum to its corners.
    if ($urandom % 6 == 0) begin
      foreach (f.data[index]) begin
        f.data[index] = ($urandom % 2) ? 8'hFF : 8'h00;
      end
    end
    f.sig_valid = ($urandom % 100) < 80;
    case ($urandom % 4)
      0: f.sig_pos = body - 20;
      1: f.sig_pos = urange(0, 140);
      default: f.sig_pos = urange(0, body - 20);
    endcase
    if (f.sig_pos > body - 20) begin
      f.sig_pos = body - 20;
    end
    f.sig_crc_part = $urandom;
    if (f.sig_valid) begin
      for (int index = 0; index < 8; index++) f.data[f.sig_pos+index] = 8'h00;
      for (int index = 16; index < 20; index++) f.data[f.sig_pos+index] = 8'h00;
    end
    return f;
  endfunction

  // The last beat stays valid, and the caller drops it before idle cycles. Verilator lost
  // the first beat of a frame when the previous frame's clear fell in the same time step.
  task automatic send_frame(input frame_t f, input int gap_pct);
    int body;
    int beats;
    logic [TX_SID_W-1:0] stream;
    body   = f.len - 4;
    beats  = (body + 63) / 64;
    stream = TX_SID_W'($urandom);
    sent_q.push_back(f);
    for (int index = 0; index < beats; index++) begin
      while (($urandom % 100) < gap_pct) begin
        beat_valid <= 1'b0;
        beat <= '0;
        @(posedge clk);
      end
      beat_valid <= 1'b1;
      beat.sop <= (index == 0);
      beat.eop <= (index == beats - 1);
      beat.nbytes <= 7'((index == beats - 1) ? body - 64 * index : 64);
      for (int lane = 0; lane < 64; lane++) begin
        beat.data[8*lane+:8] <= (64 * index + lane < body) ? f.data[64*index+lane] : 8'h00;
      end
      // The frame information is valid with the first beat only.
      info <= {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      if (index == 0) begin
        info <= '0;
        info.desc.len <= LEN_W'(f.len);
        info.desc.stream <= stream;
        info.sig_valid <= f.sig_valid;
        info.sig_pos <= LEN_W'(f.sig_pos);
        info.sig_crc_part <= f.sig_crc_part;
        info.l4 <= f.l4;
      end
      @(posedge clk);
      while (!beat_ready) begin
        @(posedge clk);
      end
    end
  endtask

  // CHECKER
  always @(posedge clk) begin
    if (rst_n && desc_valid) begin
      check_desc(desc);
    end
  end

  task automatic check_desc(input launch_desc_t d);
    frame_t f;
    bit skip;
    byte unsigned sent[];
    byte unsigned sig[];
    bit [15:0] direct;
    bit [15:0] launched;
    if (sent_q.size() == 0) begin
      fail("descriptor without a frame");
      return;
    end
    f = sent_q.pop_front();
    frames_checked++;
    if (d.sig_valid !== f.sig_valid || (f.sig_valid && (int'(d.sig_pos) != f.sig_pos ||
                                                         d.sig_crc_part !== f.sig_crc_part))) begin
      fail("signature fields not passed on");
    end
    if (d.ptp_valid !== 1'b0 || d.ptp_pos !== '0) begin
      fail("PTP fields not zero");
    end
    skip = is_skipped(f);
    if (d.csum_skip !== skip) begin
      fail($sformatf(
           "skip %0b, expected %0b (kind %0d v6 %0b o %0d u %0d len %0d sig %0b at %0d)",
           d.csum_skip,
           skip,
           f.l4.kind,
           f.l4.v6,
           f.l4.l3_pos,
           f.l4.l4_pos,
           f.len,
           f.sig_valid,
           f.sig_pos
           ));
    end
    if (skip) begin
      skipped++;
      if (field_of(f) + 1 > f.len - 5) past_end++;
    end
    if (f.l4.kind == L4_NONE || skip) begin
      if (d.csum_kind !== L4_NONE || d.csum_sig_mask !== '0) begin
        fail("uncorrected frame with a checksum kind or launch bytes");
      end
      return;
    end
    if (d.csum_kind !== f.l4.kind || int'(d.csum_pos) != field_of(f)) begin
      fail($sformatf(
           "kind %0d at %0d, expected %0d at %0d", d.csum_kind, d.csum_pos, f.l4.kind, field_of(f)
           ));
      return;
    end
    corrected++;
    if (field_of(f) >= 64) second_beat_fields++;
    if (d.csum_part !== part_expected(f)) begin
      fail($sformatf("partial sum %04x, expected %04x", d.csum_part, part_expected(f)));
    end

    // Fill the launch bytes as the encoder would, then compare the launch
    // step with the checksum of the frame as sent.
    sent = f.data;
    sig  = new[20];
    foreach (sig[index]) sig[index] = 8'h00;
    if (f.sig_valid) begin
      for (int index = 0; index < 20; index++) begin
        if (index < 8 || index >= 16) begin
          sig[index] = $urandom;
          if ($urandom % 5 == 0) sig[index] = 8'hFF;
          sent[f.sig_pos+index] = sig[index];
        end
      end
      if (f.sig_pos % 2 == 1) odd_sigs++;
      if (f.sig_pos < int'(f.l4.l4_pos) && f.sig_pos + 20 > int'(f.l4.l4_pos)) straddles++;
    end
    direct   = checksum_direct(f, sent);
    launched = checksum_at_launch(d, sig);
    if (launched !== direct) begin
      fail($sformatf(
           "checksum at launch %04x, expected %04x (kind %0d len %0d sig %0b at %0d)",
           launched,
           direct,
           f.l4.kind,
           f.len,
           f.sig_valid,
           f.sig_pos
           ));
    end
    if (f.l4.kind == L4_UDP && direct == 16'hFFFF) udp_ones++;
    if (f.l4.kind == L4_TCP && direct == 16'h0000) tcp_zero++;
  endtask

  // A frame whose checksum comes out as 0x0000 before the UDP rule: the
  // payload word after the field balances the rest of the sum.
  function automatic frame_t balanced_frame(input l4_kind_e kind);
    frame_t f;
    longint unsigned total;
    bit [15:0] sum;
    int c;
    f = random_frame(1);
    f.l4.kind = kind;
    f.sig_valid = 1'b0;
    c = field_of(f);
    if (c + 4 > f.len - 4) begin
      return f;
    end
    f.data[c+2] = 8'h00;
    f.data[c+3] = 8'h00;
    sum = part_expected(f);
    // Adding ~sum makes the total 0xFFFF, whose complement is 0x0000.
    f.data[c+2] = 8'((~sum) >> 8);
    f.data[c+3] = 8'(~sum);
    return f;
  endfunction

  // MAIN
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("phase mixed frames, cycle %0d", cycle);
    ready_pct = 70;
    for (int index = 0; index < 3000; index++) begin
      send_frame(random_frame(0), (index % 3 == 0) ? 0 : 30);
    end
    ready_pct = 100;

    $display("phase short frames back to back, cycle %0d", cycle);
    for (int index = 0; index < 3000; index++) begin
      send_frame(random_frame(1), 0);
    end

    $display("phase sums of 0x0000, cycle %0d", cycle);
    for (int index = 0; index < 200; index++) begin
      send_frame(balanced_frame((index % 2) ? L4_UDP : L4_TCP), 0);
    end

    // Reset in mid-frame, then a frame in the first cycle after it
    $display("phase reset, cycle %0d", cycle);
    for (int round = 0; round < 4; round++) begin
      fork
        begin
          send_frame(random_frame(0), 10);
          beat_valid <= 1'b0;
        end
      join_none
      ready_pct = 70;
      repeat (urange(1, 6)) @(posedge clk);
      rst_n <= 1'b0;
      disable fork;
      beat_valid <= 1'b0;
      ready_pct = 100;
      repeat (urange(1, 3)) @(posedge clk);
      sent_q.delete();
      rst_n <= 1'b1;
      send_frame(random_frame(1), 0);
      beat_valid <= 1'b0;
      repeat (10) @(posedge clk);
    end

    repeat (20) @(posedge clk);
    $display("frames %0d, corrected %0d, skipped %0d (field past L - 5: %0d)", frames_checked,
             corrected, skipped, past_end);
    $display("UDP 0xFFFF %0d, TCP 0x0000 %0d, odd signatures %0d, across u %0d, fields past 63 %0d",
             udp_ones, tcp_zero, odd_sigs, straddles, second_beat_fields);
    $display("cycles with a beat held by the encoder %0d", stalls);
    if (sent_q.size() != 0) begin
      fail($sformatf("%0d frames without a descriptor", sent_q.size()));
    end
    if (corrected == 0 || skipped == 0 || past_end == 0 || udp_ones == 0 || tcp_zero == 0 ||
        odd_sigs == 0 || straddles == 0 || second_beat_fields == 0 || stalls == 0) begin
      fail("a checksum corner was not reached");
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $fatal(1, "RESULT: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
