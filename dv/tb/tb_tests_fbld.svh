// FRAME BUILDER: HEADER MODIFIERS AND IPV4 CORRECTION

// Template slots with the offsets of their IPv4 and UDP headers
localparam int FBLD_SLOTS = 6;
localparam int FBLD_TEMPLATE_WORDS = 16 * FBLD_SLOTS;
int fbld_tpl_len[FBLD_SLOTS] = '{42, 46, 42, 42, 50, 46};
int fbld_ip_offset[FBLD_SLOTS] = '{14, 18, 14, 14, 22, 14};
int fbld_udp_offset[FBLD_SLOTS] = '{34, 38, 34, 34, 42, 38};

static function void set_modifier(tb_stream_cfg c, int m, int mode, int last, int width,
                                  bit [31:0] start, bit [31:0] end_value = 0, bit [31:0] step = 0,
                                  bit [31:0] mask = '1);
  c.word[W_MOD_CTRL+m]   = {11'd0, 5'(width - 1), 2'd0, 6'(last), 6'd0, 2'(mode)};
  c.word[W_MOD_MASK+m]   = mask;
  c.ext[X_MOD_START+4*m] = start;
  c.ext[X_MOD_END+4*m]   = end_value;
  c.ext[X_MOD_STEP+4*m]  = step;
endfunction

static function void set_ipv4(tb_stream_cfg c, int offset);
  c.word[W_IP_CTRL] = {18'd0, 6'(offset), 7'd0, 1'b1};
endfunction

task fbld_setup();
  env.load_templates(template_path);
  env.write_templates(FBLD_TEMPLATE_WORDS);
  env.analyzer_config(0, 9216, 0);
endtask

task put_template_byte(int address, byte unsigned value);
  env.template_words[address/4][8*(address%4)+:8] = value;
endtask

// Field of a seen frame, the same bit order as the modifiers
`ifdef VERILATOR
// A ref to an element of a queue of frames is refused there, so the frame is copied in.
static function bit [31:0] field_of(input tb_bytes_t data, input int last, input int width);
`else
static function bit [31:0] field_of(const ref tb_bytes_t data, input int last, input int width);
`endif
  bit [31:0] value = 0;
  for (int i = 0; i < width; i++) if (last - i / 8 >= 0) value[i] = data[last-i/8][i%8];
  return value;
endfunction

// All 256 streams: modifiers on MAC and IPv4 addresses and UDP ports, IPv4 correction with no,
// one and two VLAN tags, mixed lengths, pcap dissected by tshark
task test_fbld_streams();
  int streams[$];
  longint unsigned keys[$];
  int counts[$];
  longint unsigned base;
  int frames = 4;
  tb_cfg_stream draw = new();
  tb_cfg_modifier mac = new();
  tb_cfg_modifier field = new();
  tb_cfg_template template = new('{0, 1, 2, 3, 4, 5});
  fbld_setup();
  env.channel.delay_columns = 1300;
  env.channel.check_exact   = 1;
  env.tx_sb.open_pcap({env.out_dir, "/fbld_streams.pcap"}, {env.out_dir, "/fbld_streams.list"});
  draw.limit_length(80, 1518);
  draw.limit_period(longint'(NUM_TX_STREAMS) * 2400, longint'(NUM_TX_STREAMS) * 2400 + 5000);
  mac.step_max = 3;
  for (int s = 0; s < NUM_TX_STREAMS; s++) begin
    tb_stream_cfg c = new();
    int slot;
    int o;
    int u;
    int kind = s % 8;
    int length;
    bit ip_on = (s % 7) != 3;
    draw.draw();
    template.draw();
    slot = template.slot();
    o = fbld_ip_offset[slot];
    u = fbld_udp_offset[slot];
    case (kind)
      0: length = (fbld_tpl_len[slot] == 42) ? 64 : fbld_tpl_len[slot] + 28;
      1: length = 9216;
      default: length = draw.length;
    endcase
    c.set_rate(draw.period, draw.remainder, 1000, length);
    if (kind == 2 || kind == 5) begin
      c.word[W_GEN_CTRL][5:4] = 1;
      c.word[W_LEN_B] = 1518;
      c.word[W_LEN_STEP] = draw.step;
    end
    c.word[W_REPEAT] = frames;
    c.word[W_FIRST_SEQ] = draw.first_seq;
    c.set_builder(1, 1, (s / 8) % 2, slot, fbld_tpl_len[slot], 0, draw.prbs_seed);

    // MAC addresses: source low byte counts up, destination low bits at random
    mac.draw_counter();
    set_modifier(c, 0, MOD_INCREMENT, 11, 8, s, 8'hFF, mac.step);
    if (ip_on) begin
      set_ipv4(c, o);
      // IPv4 source at random within a mask, destination counting
      field.draw_random(32'h00FF_FFFF);
      set_modifier(c, 1, MOD_RANDOM, o + 15, 32, field.start, 0, 0, field.mask);
      field.draw_counter();
      set_modifier(c, 2, (s % 2) ? MOD_INCREMENT : MOD_DECREMENT, o + 19, field.width,
                   field.start, field.end_value, field.step);
    end else begin
      field.draw_random();
      set_modifier(c, 1, MOD_RANDOM, 5, 24, field.start, 0, 0, field.mask);
    end
    // UDP source or destination port, kept clear of the tunnel ports that tshark would
    // dissect further; some overlap the IPv4 destination
    field.draw_random();
    if (s % 16 == 5 && ip_on)
      set_modifier(c, 3, MOD_RANDOM, o + 18, 16, field.start, 0, 0, 32'h0F0F);
    else if (s % 3 == 0)
      set_modifier(c, 3, MOD_DECREMENT, u + 1, 16, 16'(3000 + s), 16'(2990 + s), 1);
    else set_modifier(c, 3, MOD_RANDOM, u + 3, 16, field.start, 0, 0, 32'h00FF);
    if (s % 64 == 13) c.word[W_BLD_CTRL][4] = 1;  // FCS error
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
  tb_report::check(env.tx_sb.matched == NUM_TX_STREAMS * frames, "frames missing");
  tb_report::check(env.channel.exact_mismatches == 0,
                   "channel did not reproduce the transmit words");
  for (int s = 0; s < NUM_TX_STREAMS; s += 5) env.check_stream_results(s, 0);
  env.check_port_counters();
endtask

// Frames of the transmit port by the stream number in their signature
class fbld_recorder extends tb_frame_sink;
  tb_bytes_t frames[int][$];

  virtual function void put(tb_frame f);
    int length = f.data.size();
    int stream;
    if (f.aborted || length < 64) return;
    if (f.data[length-10] != 8'h56 || f.data[length-9] != 8'h54) return;
    stream = {f.data[length-16], f.data[length-15]};
    frames[stream].push_back(f.data);
  endfunction
endclass

// Sum of the 16-bit header words, folded, with one word left out
static function bit [15:0] ones_sum(const ref byte unsigned header[64], input int first,
                                    input int words, input int skip);
  int unsigned sum = 0;
  for (int i = 0; i < words; i++) if (i != skip) sum += {header[first+2*i], header[first+2*i+1]};
  while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
  return 16'(sum);
endfunction

// Increment and decrement across their wrap, random within a mask, overlapping modifiers,
// fields cut at the FCS, the checksum corrected for a modifier inside the header
task test_fbld_modes();
  int streams[$];
  longint unsigned keys[$];
  int counts[$];
  longint unsigned base;
  int frames = 14;
  fbld_recorder recorder;
  tb_stream_cfg c[13];
  bit [31:0] want_inc[4][$];
  bit [31:0] want_dec[4][$];
  bit [31:0] want_overlap[$];
  bit [15:0] zero_id;
  int zero_checksums = 0;
  env.loop_on = 0;
  fbld_setup();
  recorder = new();
  env.tx_mon.sinks.push_back(recorder);
  foreach (c[s]) begin
    c[s] = fixed_gap_cfg(128, 300, frames, 1000 * s, 0);
    c[s].word[W_TPL_LEN] = fbld_tpl_len[0];
  end

  // increment: a byte, a 32-bit field at its top, a plain 16-bit counter and a 3-bit field
  set_ipv4(c[0], 14);
  set_modifier(c[0], 0, MOD_INCREMENT, 5, 8, 250, 255, 2);
  set_modifier(c[0], 1, MOD_INCREMENT, 33, 32, 32'hFFFF_FFF0, 32'hFFFF_FFFF, 3);
  set_modifier(c[0], 2, MOD_INCREMENT, 35, 16, 0, 16'hFFFF, 16'h4000);
  set_modifier(c[0], 3, MOD_INCREMENT, 4, 3, 0, 7, 3);
  want_inc[0] = '{250, 252, 254};
  want_inc[1] = '{
      32'hFFFF_FFF0,
      32'hFFFF_FFF3,
      32'hFFFF_FFF6,
      32'hFFFF_FFF9,
      32'hFFFF_FFFC,
      32'hFFFF_FFFF
  };
  want_inc[2] = '{0, 16'h4000, 16'h8000, 16'hC000};
  want_inc[3] = '{0, 3, 6};

  // decrement: the VLAN ID, a 32-bit field down to 0, a plain counter, START below END
  c[1].word[W_TPL_BASE] = 1;
  c[1].word[W_TPL_LEN] = fbld_tpl_len[1];
  set_ipv4(c[1], 18);
  set_modifier(c[1], 0, MOD_DECREMENT, 15, 12, 13, 10, 1);
  set_modifier(c[1], 1, MOD_DECREMENT, 37, 32, 5, 0, 2);
  set_modifier(c[1], 2, MOD_DECREMENT, 39, 16, 16'hFFFF, 0, 16'h5555);
  set_modifier(c[1], 3, MOD_DECREMENT, 41, 8, 3, 9, 1);
  want_dec[0] = '{13, 12, 11, 10};
  want_dec[1] = '{5, 3, 1};
  want_dec[2] = '{16'hFFFF, 16'hAAAA, 16'h5555, 0};
  want_dec[3] = '{3};

  // random within a mask, one seeded with 0
  set_ipv4(c[2], 14);
  set_modifier(c[2], 0, MOD_RANDOM, 29, 32, 32'h1234_5678, 0, 0, 32'h00FF_0F01);
  set_modifier(c[2], 1, MOD_RANDOM, 37, 20, 32'hCAFE_F00D, 0, 0, 32'h000A_5A5A);
  set_modifier(c[2], 2, MOD_RANDOM, 5, 24, 0, 0, 0, 32'h00FF_FFFF);

  // overlapping fields under two tags: the higher modifier decides, TTL inside the header
  c[3].word[W_TPL_BASE] = 4;
  c[3].word[W_TPL_LEN]  = fbld_tpl_len[4];
  set_ipv4(c[3], 22);
  set_modifier(c[3], 0, MOD_INCREMENT, 41, 16, 16'h0100, 16'h01FF, 16'h11);
  set_modifier(c[3], 1, MOD_RANDOM, 40, 8, 32'h77, 0, 0, 32'h0F);
  set_modifier(c[3], 2, MOD_DECREMENT, 42, 24, 24'hABCDEF, 24'hA00000, 24'h010101);
  set_modifier(c[3], 3, MOD_INCREMENT, 30, 8, 1, 255, 1);
  for (longint v = 24'hABCDEF; want_overlap.size() < frames;) begin
    want_overlap.push_back(32'(v));
    v = (v < 24'hA00000 + 24'h010101) ? 24'hABCDEF : v - 24'h010101;
  end

  // 64-byte frames without a signature: fields at and past L-4 are not written
  c[4].set_fixed_gap(64, 300);
  c[4].set_builder(0, 1, 0, 2, fbld_tpl_len[2], 0, 31'h0);
  set_ipv4(c[4], 14);
  set_modifier(c[4], 0, MOD_INCREMENT, 61, 16, 16'h1234, 16'hFFFF, 1);
  set_modifier(c[4], 1, MOD_INCREMENT, 63, 32, 32'h89AB_CDEF, 32'hFFFF_FFFF, 1);
  set_modifier(c[4], 2, MOD_INCREMENT, 59, 16, 16'h5A00, 16'hFFFF, 1);

  // an odd offset, the IPv4 ID counting through a checksum of 0x0000, a modifier on the
  // checksum that the correction replaces
  c[5].word[W_TPL_BASE] = 3;
  c[5].word[W_IP_CTRL]  = {18'd0, 6'd15, 7'd0, 1'b1};
  begin
    byte unsigned header[64];
    for (int i = 0; i < 64; i++) header[i] = env.model.template_mem[64*3+i];
    header[16] = 8'(((128 - 18) >> 8) & 8'hFF);
    header[17] = 8'((128 - 18) & 8'hFF);
    header[18] = 0;
    header[19] = 0;
    header[24] = 0;
    header[25] = 0;
    zero_id = ~ones_sum(header, 14, 10, -1);  // makes the header sum 0xFFFF
  end
  set_modifier(c[5], 0, MOD_INCREMENT, 19, 16, 32'(zero_id - 3), 16'hFFFF, 1);
  set_modifier(c[5], 1, MOD_RANDOM, 25, 16, 32'h1, 0, 0, 32'hFFFF);

  // IPv4 header past byte 44: no correction, the modified header keeps its old checksum
  c[6].word[W_IP_CTRL] = {18'd0, 6'd46, 7'd0, 1'b1};
  set_modifier(c[6], 0, MOD_INCREMENT, 33, 8, 0, 255, 5);

  // an IPv4 option: the UDP length after it, a modifier on the option word
  c[8].word[W_TPL_BASE] = 5;
  c[8].word[W_TPL_LEN]  = fbld_tpl_len[5];
  set_ipv4(c[8], 14);
  set_modifier(c[8], 0, MOD_INCREMENT, 37, 16, 16'hFFFE, 16'hFFFF, 1);
  set_modifier(c[8], 1, MOD_DECREMENT, 41, 16, 5006, 5000, 1);

  // modifiers and correction on stepped lengths through 9,216
  c[7].word[W_GEN_CTRL][5:4] = 1;
  c[7].word[W_LEN_A] = 64;
  c[7].word[W_LEN_B] = 9216;
  c[7].word[W_LEN_STEP] = 1117;
  set_ipv4(c[7], 14);
  set_modifier(c[7], 0, MOD_DECREMENT, 37, 16, 16'hFFFF, 16'hFFF0, 2);

  // protocol and IHL are read before the modifiers; the length fields overwrite modifiers
  set_ipv4(c[9], 14);
  set_modifier(c[9], 0, MOD_INCREMENT, 23, 8, 6, 6, 0);
  set_modifier(c[9], 1, MOD_INCREMENT, 14, 4, 6, 6, 0);
  set_modifier(c[9], 2, MOD_RANDOM, 17, 16, 32'h5EED, 0, 0, 32'hFFFF);
  set_modifier(c[9], 3, MOD_INCREMENT, 39, 16, 100, 200, 9);

  // a hand-made header with checksum 0xFFFF and ID 0xFFFF in slot 6: the ID cleared by a
  // modifier keeps 0xFFFF, as does a header with no changed word
  for (int i = 0; i < 64; i++) put_template_byte(64 * 6 + i, env.model.template_mem[i]);
  put_template_byte(64 * 6 + 16, 0);
  put_template_byte(64 * 6 + 17, 128 - 18);
  for (int i = 18; i < 20; i++) put_template_byte(64 * 6 + i, 8'hFF);
  for (int i = 24; i < 26; i++) put_template_byte(64 * 6 + i, 8'hFF);

  // IHL 15 in slot 7: the header reaches past byte 63, the UDP length lies at bytes 78 and 79
  for (int i = 0; i < 64; i++) put_template_byte(64 * 7 + i, env.model.template_mem[i]);
  put_template_byte(64 * 7 + 14, 8'h4F);
  env.write_templates(16 * 8);
  c[12].word[W_TPL_BASE] = 7;
  set_ipv4(c[12], 14);
  set_modifier(c[12], 0, MOD_INCREMENT, 61, 8, 0, 255, 37);
  set_modifier(c[12], 1, MOD_RANDOM, 63, 16, 32'h600D, 0, 0, 32'hFFFF);
  for (int s = 10; s < 12; s++) begin
    c[s].word[W_TPL_BASE] = 6;
    set_ipv4(c[s], 14);
  end
  set_modifier(c[10], 0, MOD_INCREMENT, 19, 16, 0, 0, 0);

  foreach (c[s]) env.program_stream(s, c[s]);
  env.regs.commit_streams();
  base = env.safe_start_key(1000);
  foreach (c[s]) begin
    streams.push_back(s);
    keys.push_back(base + longint'(97 * s));
    counts.push_back(frames);
  end
  expect_streams(streams, keys, counts);
  foreach (streams[i]) env.start_stream(streams[i], keys[i]);
  env.drain(100000);
  env.print_tx_summary();
  tb_report::check(env.tx_sb.matched == frames * $size(c), "frames missing");

  // fields of the seen frames against the sequences written out above
  for (int s = 0; s < 4; s++)
    tb_report::check(recorder.frames[s].size() == frames, $sformatf(
                     "[fbld] stream %0d: %0d frames recorded", s, recorder.frames[s].size()));
  for (int k = 0; k < recorder.frames[0].size(); k++) begin
    int last [4] = '{5, 33, 35, 4};
    int width[4] = '{8, 32, 16, 3};
    for (int m = 0; m < 4; m++) begin
      bit [31:0] seen = field_of(recorder.frames[0][k], last[m], width[m]);
      bit [31:0] want = want_inc[m][k%want_inc[m].size()];
      tb_report::check(seen == want, $sformatf(
                       "[fbld] increment %0d frame %0d: 0x%0h, expected 0x%0h", m, k, seen, want
                       ));
    end
  end
  for (int k = 0; k < recorder.frames[1].size(); k++) begin
    int last [4] = '{15, 37, 39, 41};
    int width[4] = '{12, 32, 16, 8};
    for (int m = 0; m < 4; m++) begin
      bit [31:0] seen = field_of(recorder.frames[1][k], last[m], width[m]);
      bit [31:0] want = want_dec[m][k%want_dec[m].size()];
      tb_report::check(seen == want, $sformatf(
                       "[fbld] decrement %0d frame %0d: 0x%0h, expected 0x%0h", m, k, seen, want
                       ));
    end
  end
  begin
    int last[3] = '{29, 37, 5};
    int width[3] = '{32, 20, 24};
    bit [31:0] mask[3] = '{32'h00FF_0F01, 32'h000A_5A5A, 32'h00FF_FFFF};
    bit [31:0] changed[3] = '{0, 0, 0};
    tb_bytes_t template_bytes = new[64];
    for (int i = 0; i < 64; i++) template_bytes[i] = env.model.template_mem[i];
    for (int k = 0; k < recorder.frames[2].size(); k++) begin
      for (int m = 0; m < 3; m++) begin
        bit [31:0] seen = field_of(recorder.frames[2][k], last[m], width[m]);
        bit [31:0] kept = field_of(template_bytes, last[m], width[m]);
        tb_report::check((seen & ~mask[m]) == (kept & ~mask[m]), $sformatf(
                         "[fbld] random %0d frame %0d: 0x%0h changes bits outside mask 0x%0h",
                         m,
                         k,
                         seen,
                         mask[m]
                         ));
        changed[m] |= seen ^ kept;
      end
    end
    for (int m = 0; m < 3; m++)
    tb_report::check(changed[m] == mask[m], $sformatf(
                     "[fbld] random %0d changed bits 0x%0h of mask 0x%0h", m, changed[m], mask[m]
                     ));
  end
  for (int k = 0; k < recorder.frames[3].size(); k++) begin
    bit [31:0] seen = field_of(recorder.frames[3][k], 42, 24);
    tb_report::check(
        seen == want_overlap[k], $sformatf(
        "[fbld] overlap frame %0d: bytes 40 to 42 0x%0h, expected 0x%0h", k, seen, want_overlap[k]
        ));
  end
  for (int k = 0; k < recorder.frames[5].size(); k++) begin
    bit [15:0] id = field_of(recorder.frames[5][k], 19, 16);
    bit [15:0] checksum = field_of(recorder.frames[5][k], 25, 16);
    if (id != zero_id) continue;
    zero_checksums++;
    tb_report::check(checksum == 0, $sformatf(
                     "[fbld] IPv4 ID 0x%04x gives checksum 0x%04x, expected 0x0000", id, checksum
                     ));
  end
  tb_report::check(zero_checksums == 1, "[fbld] no frame had its checksum corrected to 0x0000");
  for (int s = 10; s < 12; s++) begin
    tb_report::check(recorder.frames[s].size() == frames, $sformatf(
                     "[fbld] stream %0d: %0d frames recorded", s, recorder.frames[s].size()));
    for (int k = 0; k < recorder.frames[s].size(); k++)
    tb_report::check(field_of(recorder.frames[s][k], 25, 16) == 16'hFFFF, $sformatf(
                     "[fbld] stream %0d frame %0d: checksum 0x%04x, expected 0xFFFF",
                     s,
                     k,
                     field_of(
                         recorder.frames[s][k], 25, 16
                     )
                     ));
  end
  for (int k = 0; k < recorder.frames[12].size(); k++) begin
    bit [15:0] option_word = field_of(recorder.frames[12][k], 39, 16);
    bit [15:0] udp_length = field_of(recorder.frames[12][k], 79, 16);
    tb_report::check(
        option_word == {env.model.template_mem[38], env.model.template_mem[39]}, $sformatf(
        "[fbld] IHL 15 frame %0d: bytes 38 and 39 changed to 0x%04x", k, option_word));
    tb_report::check(udp_length == 16'(128 - 4 - 74), $sformatf(
                     "[fbld] IHL 15 frame %0d: UDP length %0d at bytes 78 and 79, expected 50",
                     k,
                     udp_length
                     ));
  end
  env.check_port_counters();
endtask

// Modifier sequences across commits, a shadow write without a commit, stop and restart, and a
// transmit path reset
task test_fbld_commit();
  tb_seq_checker follower;
  tb_stream_cfg a;
  tb_stream_cfg b;
  longint unsigned key;
  setup_traffic();
  env.write_templates(FBLD_TEMPLATE_WORDS);
  env.loop_on = 0;
  follower = new(env.model);
  env.tx_mon.sinks.delete();
  env.tx_mon.sinks.push_back(follower);

  a = new();
  a.set_rate(2500, 0, 0, 128);
  a.word[W_FIRST_SEQ] = 77;
  a.set_builder(1, 1, 1, 1, fbld_tpl_len[1], 0, 31'h99);
  set_ipv4(a, 18);
  set_modifier(a, 0, MOD_INCREMENT, 15, 12, 1, 40, 1);
  set_modifier(a, 1, MOD_RANDOM, 33, 32, 32'h0BAD_CAFE, 0, 0, 32'h0000_FFFF);
  set_modifier(a, 2, MOD_DECREMENT, 39, 16, 6000, 5000, 3);
  set_modifier(a, 3, MOD_INCREMENT, 37, 32, 32'h0A00_0000, 32'h0AFF_FFFF, 7);
  env.program_stream(0, a);
  b = fixed_gap_cfg(200, 500, 0, 9000, 4);
  b.word[W_TPL_LEN] = fbld_tpl_len[4];
  set_ipv4(b, 22);
  set_modifier(b, 0, MOD_RANDOM, 5, 32, 32'h1, 0, 0, 32'h00F0_F0F0);
  set_modifier(b, 1, MOD_INCREMENT, 27, 16, 16'hFFF0, 16'hFFFF, 1);
  env.program_stream(1, b);
  env.regs.commit_streams();
  key = env.safe_start_key();
  env.start_stream(0, key);
  env.start_stream(1, key + 40);
  follower.expect_stream(0, 77, a);
  follower.expect_stream(1, 9000, b);
  env.wait_cycles(3000);

  // written to the shadow bank only: frames keep the active modifiers
  begin
    tb_stream_cfg a2 = a.copy();
    a2.ext[X_MOD_STEP+4*3] = 1000;
    a2.word[W_MOD_MASK+1]  = 32'hFFFF_0000;
    env.program_stream(0, a2);
    env.wait_cycles(2500);

    // committed: new step and mask from the next unreleased frame on
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
    follower.new_config(0, a2);
    env.regs.wait_commit_idle();
    env.wait_cycles(2500);
    a = a2;
  end

  // modes changed in mid-traffic, twice back to back; the state carries over
  for (int round = 0; round < 2; round++) begin
    tb_stream_cfg a2 = a.copy();
    tb_stream_cfg b2 = b.copy();
    a2.word[W_MOD_CTRL+1][1:0] = (round == 0) ? MOD_INCREMENT : MOD_RANDOM;
    a2.ext[X_MOD_END+4*1] = 32'h0BAD_FFFF;
    a2.ext[X_MOD_STEP+4*1] = 32'h100;
    b2.word[W_MOD_CTRL+0][1:0] = (round == 0) ? MOD_OFF : MOD_RANDOM;
    b2.word[W_LEN_A] = (round == 0) ? 300 : 150;
    b2.word[W_LEN_B] = b2.word[W_LEN_A];
    env.program_stream(0, a2);
    env.program_stream(1, b2);
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
    follower.new_config(0, a2);
    follower.new_config(1, b2);
    env.regs.wait_commit_idle();
    env.wait_cycles(2500);
    a = a2;
    b = b2;
  end

  // lengths only: the modifier sequences run on without a skip
  begin
    tb_stream_cfg a2 = a.copy();
    a2.word[W_LEN_A] = 1000;
    a2.word[W_LEN_B] = 1000;
    env.program_stream(0, a2);
    env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
    follower.new_config(0, a2);
    env.regs.wait_commit_idle();
    env.wait_cycles(3000);
    a = a2;
  end

  // stop and restart: the sequences begin again at frame 0
  env.regs.stream_cmd(1, STREAM_OP_STOP);
  env.wait_cycles(3000);
  follower.expect_stream(1, b.word[W_FIRST_SEQ], b);
  env.start_stream(1, env.safe_start_key());
  env.wait_cycles(4000);
  env.regs.stream_cmd(0, STREAM_OP_STOP);
  env.wait_cycles(3000);
  follower.expect_stream(0, a.word[W_FIRST_SEQ], a);
  env.start_stream(0, env.safe_start_key());
  env.wait_cycles(3000);

  // transmit path reset in mid-traffic: both streams begin at frame 0 on their next start
  env.regs.write(REG_CTRL, 1);
  env.wait_cycles(40);
  env.regs.write(REG_CTRL, 0);
  follower.expect_stream(0, a.word[W_FIRST_SEQ], a);
  follower.expect_stream(1, b.word[W_FIRST_SEQ], b);
  key = env.safe_start_key();
  env.start_stream(0, key);
  env.start_stream(1, key + 40);
  env.wait_cycles(3000);
  env.regs.stream_cmd(0, STREAM_OP_STOP);
  env.regs.stream_cmd(1, STREAM_OP_STOP);
  env.wait_cycles(2000);
  follower.report();
  tb_report::check(follower.unmatched == 0, "frames matched no stream");
  tb_report::check(follower.frames[0] > 20 && follower.frames[1] > 10,
                   "streams sent too few frames");
  tb_report::check(follower.switches[0] == 4 && follower.switches[1] == 2, $sformatf(
                   "configuration switches %0d and %0d, expected 4 and 2",
                   follower.switches[0],
                   follower.switches[1]
                   ));
endtask
