// Top-level tests of the transport checksums: the twelve header stacks, launch-time fields,
// frames left uncorrected, commits, a transmit reset and stamps.
class tb_tests_l4;
  tb_tests base;
  tb_env env;
  virtual tb_if vif;

  // Stack s = 2 * (3 * IPv6 + tags) + TCP has its template in slots 8 + 2s and 9 + 2s
  localparam int STACKS = 12;
  localparam int STACK_FIRST_SLOT = 8;
  localparam int STACK_TEMPLATE_WORDS = 16 * (STACK_FIRST_SLOT + 2 * STACKS);
  // slots of templates made here from the stack templates
  localparam int SLOT_SHIFTED_UDP = 32;  // untagged UDP over IPv4 moved to byte 2
  localparam int SLOT_SHIFTED_TCP = 34;
  localparam int SLOT_ZERO_SUM = 36;  // three slots each, with a word that makes the sum 0xFFFF
  localparam int SLOT_OPTIONS_UDP = 46;  // IHL 15
  localparam int SLOT_OPTIONS_TCP = 48;
  localparam int SLOT_ICMP = 50;
  // Gap of the edge streams, which together take less than a tenth of the port
  localparam int EDGE_GAP = 20000;

  function new(tb_tests base);
    this.base = base;
    env = base.env;
    vif = base.vif;
  endfunction

  task run(string name, output bit known);
    known = 1;
    case (name)
      "l4_stacks": test_stacks();
      "l4_edges": test_edges();
      "dr_c2_line_rate": test_dr_c2_line_rate();
      "dr_c1_long_end": test_long_end();
      "l4_commit_reset": test_commit_reset();
      "l4_stamps": test_stamps();
      default: known = 0;
    endcase
  endtask

  // STACKS
  static function bit stack_v6(int stack);
    return stack >= 6;
  endfunction

  static function int stack_tags(int stack);
    return (stack % 6) / 2;
  endfunction

  static function bit stack_tcp(int stack);
    return stack % 2 == 1;
  endfunction

  static function int stack_o(int stack);
    return 14 + 4 * stack_tags(stack);
  endfunction

  static function int stack_u(int stack);
    return stack_o(stack) + (stack_v6(stack) ? 40 : 20);
  endfunction

  static function int stack_field(int stack);
    return stack_u(stack) + (stack_tcp(stack) ? 16 : 6);
  endfunction

  static function int stack_tpl_len(int stack);
    return stack_u(stack) + (stack_tcp(stack) ? 20 : 8);
  endfunction

  static function string stack_name(int stack);
    string network = stack_v6(stack) ? "IPv6" : "IPv4";
    string transport = stack_tcp(stack) ? "TCP" : "UDP";
    return $sformatf("%s/%0d tags/%s", network, stack_tags(stack), transport);
  endfunction

  // Shortest frame whose end signature leaves the checksum correct
  static function int shortest(int stack);
    return stack_field(stack) + 26;
  endfunction

  static function void set_ip_ctrl(tb_stream_cfg c, int offset, bit ipv6, bit l4, bit ip = 1);
    c.word[W_IP_CTRL] = {18'd0, 6'(offset), 5'd0, l4, ipv6, ip};
  endfunction

  static function void set_stack(tb_stream_cfg c, int stack, bit l4 = 1);
    c.word[W_TPL_BASE] = STACK_FIRST_SLOT + 2 * stack;
    c.word[W_TPL_LEN]  = stack_tpl_len(stack);
    set_ip_ctrl(c, stack_o(stack), stack_v6(stack), l4);
  endfunction

  task stack_setup(int sig_offset = 0);
    env.load_templates(base.template_path);
    env.write_templates(STACK_TEMPLATE_WORDS);
    env.analyzer_config(0, 9216, sig_offset);
  endtask

  // A template of the stack's bytes written at a slot through the window
  task write_template(int slot, byte unsigned bytes[$]);
    while (bytes.size() % 4 != 0) bytes.push_back(0);
    for (int i = 0; i < bytes.size(); i += 4) begin
      bit [31:0] word = {bytes[i+3], bytes[i+2], bytes[i+1], bytes[i]};
      env.regs.write(TEMPLATE_BASE + 20'(64 * slot + i), word);
      for (int b = 0; b < 4; b++) env.model.template_mem[64*slot+i+b] = word[8*b+:8];
    end
  endtask

  function void stack_bytes(int stack, ref byte unsigned bytes[$]);
    bytes = {};
    for (int i = 0; i < stack_tpl_len(stack); i++)
    bytes.push_back(env.model.template_mem[64*(STACK_FIRST_SLOT+2*stack)+i]);
  endfunction

  // IPv4 header checksum of a template, its own field taken as zero
  static function void ipv4_header_checksum(ref byte unsigned bytes[$], input int o);
    longint unsigned sum = 0;
    bit [15:0] value;
    int words = 2 * int'(bytes[o][3:0]);
    bytes[o+10] = 0;
    bytes[o+11] = 0;
    for (int i = 0; i < words; i++) sum += 64'({bytes[o+2*i], bytes[o+2*i+1]});
    value = ~tb_model::fold16(sum);
    bytes[o+10] = value[15:8];
    bytes[o+11] = value[7:0];
  endfunction

  // The channel takes no frames, so that a drain ends once the transmit side has
  function void loop_off();
    env.loop_on = 0;
    env.tx_mon.sinks.delete();
    env.tx_mon.sinks.push_back(env.tx_sb);
  endfunction

  // Keys of streams started together, offset from a base by the given bytes
  task start_all(int streams[$], longint unsigned offsets[$], int counts[$],
                 int margin_cycles = 1000);
    longint unsigned keys  [$];
    longint unsigned start;
    // about 40 cycles for each start command
    if (margin_cycles < 40 * streams.size()) margin_cycles = 40 * streams.size();
    start = env.safe_start_key(margin_cycles);
    foreach (streams[i]) keys.push_back((start + offsets[i]) & STIME_MASK);
    base.expect_streams(streams, keys, counts);
    foreach (streams[i]) env.start_stream(streams[i], keys[i]);
  endtask

  // THE MODEL'S SUM AGAINST THE RECEIVER'S
  // Frames of every stack with random bytes and lengths, their lengths written and the checksum
  // from the model: the receiver's sum in C must hold, and fail once a byte is changed.
  function void check_model_sums();
    int failures = 0;
    for (int stack = 0; stack < STACKS; stack++) begin
      for (int trial = 0; trial < 8; trial++) begin
        tb_bytes_t data;
        byte unsigned header[$];
        int length = (trial == 0) ? shortest(stack) : $urandom_range(shortest(stack), 1600);
        int o = stack_o(stack);
        int u = stack_u(stack);
        int field = stack_field(stack);
        bit [15:0] value;
        int sum;
        stack_bytes(stack, header);
        data = new[length];
        foreach (data[i]) data[i] = (i < header.size()) ? header[i] : 8'($urandom);
        if (stack_v6(stack)) begin
          data[o+4] = 8'((length - 44 - o) >> 8);
          data[o+5] = 8'(length - 44 - o);
        end else begin
          data[o+2] = 8'((length - 4 - o) >> 8);
          data[o+3] = 8'(length - 4 - o);
        end
        if (!stack_tcp(stack)) begin
          data[u+4] = 8'((length - 4 - u) >> 8);
          data[u+5] = 8'(length - 4 - u);
        end
        value = tb_model::transport_checksum(data, stack_v6(stack), o, u, stack_tcp(stack) ? 6 : 17,
                                             field);
        data[field] = value[15:8];
        data[field+1] = value[7:0];
        sum = transport_sum_of(data, length - 4, o);
        if (sum != 16'hFFFF) failures++;
        data[$urandom_range(u, length-5)] ^= 8'h10;
        if (transport_sum_of(data, length - 4, o) == 16'hFFFF) failures++;
      end
    end
    tb_report::check(failures == 0, $sformatf(
                     "[l4] %0d model checksums disagree with the receiver's sum", failures));
  endfunction

  function void check_transport_totals(int unsigned validated, bit [63:0] skipped);
    tb_report::check(env.tx_sb.csum_errors == 0, $sformatf(
                     "[l4] %0d transport checksums failed", env.tx_sb.csum_errors));
    tb_report::check(
        env.tx_sb.csum_checked == validated, $sformatf(
        "[l4] %0d transport checksums validated, expected %0d", env.tx_sb.csum_checked, validated));
    tb_report::check(
        env.model.csum_skip == skipped, $sformatf(
        "[l4] model skipped %0d corrections, expected %0d", env.model.csum_skip, skipped));
  endfunction

  // Every event of the transport cover points, or without all only the count of each
  function void check_events(bit all = 1);
    string names[$] = '{
        "next_word_column_0",
        "next_word_column_1",
        "next_word_column_2",
        "next_word_column_3",
        "odd_signature",
        "udp_ffff",
        "tcp_zero",
        "shared_word",
        "field_past_end",
        "sig_field",
        "sig_addresses",
        "sig_protocol",
        "sig_l3_length",
        "sig_udp_length"
    };
    foreach (names[i]) begin
      int unsigned count = 0;
      if (env.tx_sb.csum_events.exists(names[i])) count = env.tx_sb.csum_events[names[i]];
      $display("[l4] %s: %0d frames", names[i], count);
      if (all) tb_report::check(count != 0, $sformatf("[l4] no frame for %s", names[i]));
    end
    for (int stack = 0; stack < STACKS; stack++) begin
      $display("[l4] %s: %0d checksums written", stack_name(stack),
               env.tx_sb.csum_stack_written[stack]);
      if (all)
        tb_report::check(env.tx_sb.csum_stack_written[stack] != 0, $sformatf(
                         "[l4] no checksum written for %s", stack_name(stack)));
    end
  endfunction

  // 1. ALL STACKS OVER 256 STREAMS
  // Lengths from 64 to 9,216 with odd ones, signatures from the start and from the end at even
  // and odd offsets, modifiers on MAC and IP addresses and ports, PRBS and incrementing payload.
  // Every byte against the model, every checksum that must hold by the receiver's sum here and
  // by tshark on the pcap.
  task test_stacks();
    int streams[$];
    longint unsigned offsets[$];
    int counts[$];
    int frames = 4;
    tb_cfg_stream draw = new();
    tb_cfg_modifier field = new();
    stack_setup();
    check_model_sums();
    env.channel.delay_columns = 1300;
    env.channel.check_exact   = 1;
    env.tx_sb.open_pcap({env.out_dir, "/l4_stacks.pcap"}, {env.out_dir, "/l4_stacks.list"});
    draw.limit_period(longint'(NUM_TX_STREAMS) * 2400, longint'(NUM_TX_STREAMS) * 2400 + 5000);
    for (int s = 0; s < NUM_TX_STREAMS; s++) begin
      tb_stream_cfg c = new();
      int stack = s % STACKS;
      int kind = (s / STACKS) % 8;
      int o = stack_o(stack);
      int u = stack_u(stack);
      int tpl_len = stack_tpl_len(stack);
      int source_last = stack_v6(stack) ? o + 23 : o + 15;
      int destination_last = stack_v6(stack) ? o + 39 : o + 19;
      int length;
      int shortest_len;
      int room;
      bit from_end;
      int offset;
      draw.limit_length(shortest(stack), 1518);
      draw.draw();
      case (kind)
        0: length = shortest(stack);
        1: length = 9216 - s % 2;
        4: length = 64;
        default: length = draw.length;
      endcase
      c.set_rate(draw.period, draw.remainder, 1000, length);
      shortest_len = length;
      if (kind == 2) begin
        c.word[W_GEN_CTRL][5:4] = 1;  // stepped by an odd step
        c.word[W_LEN_B] = 2000;
        c.word[W_LEN_STEP] = draw.step | 1;
      end
      if (kind == 3) begin
        c.word[W_GEN_CTRL][5:4] = 2;  // random up to 9,216
        c.word[W_LEN_A] = shortest(stack);
        c.word[W_LEN_B] = 9216;
        c.word[W_LEN_SEED] = draw.len_seed;
        shortest_len = shortest(stack);
      end
      c.word[W_REPEAT] = frames;
      c.word[W_FIRST_SEQ] = draw.first_seq;

      // signature in the payload, from the end or from the start, at even and odd offsets
      room = shortest_len - 24 - tpl_len;
      from_end = s % 3 != 0 || room < 0;
      if (kind == 4) offset = 0;
      else if (from_end) offset = $urandom_range(0, (room > 300) ? 300 : (room < 0) ? 0 : room);
      else offset = tpl_len + $urandom_range(0, (room > 300) ? 300 : room);
      c.set_builder(1, from_end, (s / 8) % 2, 0, tpl_len, offset, draw.prbs_seed);
      set_stack(c, stack);

      // MAC and IP addresses, a port
      base.set_modifier(c, 0, MOD_INCREMENT, 5, 8, s, 8'hFF, 1 + s % 3);
      field.draw_random(32'h00FF_FFFF);
      base.set_modifier(c, 1, MOD_RANDOM, source_last, 32, field.start, 0, 0, field.mask);
      field.draw_counter();
      base.set_modifier(c, 2, (s % 2) ? MOD_INCREMENT : MOD_DECREMENT, destination_last,
                        field.width, field.start, field.end_value, field.step);
      // ports stay above 32,767, clear of the ports that tshark dissects further
      if (u + 3 <= 63 && s % 2 == 0)
        base.set_modifier(c, 3, MOD_RANDOM, u + 3, 16, $urandom, 0, 0, 32'h3FFF);
      else base.set_modifier(c, 3, MOD_DECREMENT, u + 1, 16, 45000 + s, 44990 + s, 1);
      if (s % 64 == 13) c.word[W_BLD_CTRL][4] = 1;  // FCS error
      env.program_stream(s, c);
      streams.push_back(s);
      offsets.push_back(longint'($urandom_range(0, 600000)));
      counts.push_back(frames);
    end
    env.regs.commit_streams();
    start_all(streams, offsets, counts, NUM_TX_STREAMS * 40);
    env.drain(400000);
    env.tx_sb.close_pcap();
    env.print_tx_summary();
    tb_report::check(env.tx_sb.matched == NUM_TX_STREAMS * frames, "frames missing");
    tb_report::check(env.tx_sb.csum_errors == 0, "transport checksums failed");
    check_events(0);
    for (int stack = 0; stack < STACKS; stack++)
      tb_report::check(env.tx_sb.csum_stack_written[stack] != 0, $sformatf(
                       "[l4] no checksum written for %s", stack_name(stack)));
    tb_report::check(env.channel.exact_mismatches == 0,
                     "channel did not reproduce the transmit words");
    for (int s = 0; s < NUM_TX_STREAMS; s += 5) env.check_stream_results(s, 0);
    env.check_port_counters();
  endtask

  // 2. EDGES
  // Shortest frames of each stack, the field in the word after the start word from every
  // column, checksums of 0xFFFF and 0x0000, each overlap alone, and frames that ask for the
  // correction and get none. All streams run side by side.
  task test_edges();
    int streams[$];
    longint unsigned offsets[$];
    int counts[$];
    int frames = 4;
    int stream = 0;
    int unsigned validated = 0;
    bit [63:0] skipped = 0;
    int pair_stream = -1;
    byte unsigned bytes[$];
    stack_setup();
    loop_off();

    // shortest frames with an end signature: one byte less is left uncorrected
    for (int stack = 0; stack < STACKS; stack++) begin
      for (int shorter = 0; shorter < 2; shorter++) begin
        tb_stream_cfg c = base.fixed_gap_cfg(shortest(stack) - shorter, EDGE_GAP, frames);
        set_stack(c, stack);
        env.program_stream(stream, c);
        streams.push_back(stream++);
        if (shorter) skipped += frames;
        else validated += frames;
      end
    end

    // untagged UDP and TCP over IPv4 moved to byte 2: from every start column the field lies in
    // the word after the start word. Starts advance one column a frame, 8 + L + GAP being 8
    // modulo 32. The untagged UDP stack reaches that word from columns 0 and 1.
    stack_bytes(0, bytes);
    bytes = bytes[12:$];
    write_template(SLOT_SHIFTED_UDP, bytes);
    stack_bytes(1, bytes);
    bytes = bytes[12:$];
    write_template(SLOT_SHIFTED_TCP, bytes);
    for (int i = 0; i < 3; i++) begin
      tb_stream_cfg c = base.fixed_gap_cfg(100 + i, EDGE_GAP - 132 - i, 8);
      if (i < 2) begin
        c.word[W_TPL_BASE] = (i == 0) ? SLOT_SHIFTED_UDP : SLOT_SHIFTED_TCP;
        c.word[W_TPL_LEN]  = stack_tpl_len(i) - 12;
        set_ip_ctrl(c, 2, 0, 1);
      end else set_stack(c, 0);
      env.program_stream(stream, c);
      streams.push_back(stream++);
      validated += 8;
    end

    // a template word after the header that brings the sum to 0xFFFF: UDP sends 0xFFFF and
    // TCP 0x0000, on every frame, since nothing else changes
    begin
      int zero_stacks[3] = '{0, 8, 1};
      foreach (zero_stacks[i]) begin
        int stack = zero_stacks[i];
        int slot = SLOT_ZERO_SUM + 3 * i;
        tb_stream_cfg c = base.fixed_gap_cfg(301, EDGE_GAP, frames);
        tb_tx_desc d = new();
        tb_bytes_t data;
        bit [15:0] raw_value;
        bit fit;
        stack_bytes(stack, bytes);
        bytes.push_back(0);
        bytes.push_back(0);
        write_template(slot, bytes);
        set_stack(c, stack);
        c.word[W_TPL_BASE] = slot;
        c.word[W_TPL_LEN] = stack_tpl_len(stack) + 2;
        c.word[W_BLD_CTRL][0] = 0;
        d.cfg = c;
        d.len = 301;
        d.stream = stream;
        data = env.model.build_frame(d, 0, fit);
        raw_value = {data[stack_field(stack)], data[stack_field(stack)+1]};
        if (!stack_tcp(stack) && raw_value == 16'hFFFF) raw_value = 0;
        bytes[$-1] = raw_value[15:8];
        bytes[$]   = raw_value[7:0];
        write_template(slot, bytes);
        env.program_stream(stream, c);
        streams.push_back(stream++);
        validated += frames;
      end
    end

    // a signature from the start over one field alone, or over one with the protocol
    begin
      int sig_stack[8] = '{0, 0, 1, 1, -1, -2, 6, 7};
      int sig_pos  [8] = '{0, 4, 24, 51, 60, 61, 0, 73};
      bit corrected[8] = '{0, 0, 0, 0, 0, 1, 0, 1};
      stack_bytes(0, bytes);
      bytes[14] = 8'h4F;
      bytes.insert(34, 0);
      for (int i = 1; i < 40; i++) bytes.insert(34, 8'h01);  // no-operation options
      ipv4_header_checksum(bytes, 14);
      write_template(SLOT_OPTIONS_UDP, bytes);
      stack_bytes(1, bytes);
      bytes[14] = 8'h4F;
      for (int i = 0; i < 40; i++) bytes.insert(34, 8'h01);
      ipv4_header_checksum(bytes, 14);
      write_template(SLOT_OPTIONS_TCP, bytes);
      foreach (sig_stack[i]) begin
        tb_stream_cfg c = base.fixed_gap_cfg(200, EDGE_GAP, frames);
        if (sig_stack[i] >= 0) set_stack(c, sig_stack[i]);
        else begin
          c.word[W_TPL_BASE] = (sig_stack[i] == -1) ? SLOT_OPTIONS_UDP : SLOT_OPTIONS_TCP;
          c.word[W_TPL_LEN]  = (sig_stack[i] == -1) ? 82 : 94;
          set_ip_ctrl(c, 14, 0, 1);
        end
        c.word[W_BLD_CTRL][1] = 0;
        c.word[W_SIG_OFFSET]  = sig_pos[i];
        env.program_stream(stream, c);
        streams.push_back(stream++);
        if (corrected[i]) validated += frames;
        else skipped += frames;
      end
    end

    // asked for and not given: no IP_EN, an offset past 44, ICMP, and a UDP template over
    // IPv6 with L4_EN clear, which keeps its zero field. None is counted.
    stack_bytes(0, bytes);
    bytes[23] = 1;
    ipv4_header_checksum(bytes, 14);
    write_template(SLOT_ICMP, bytes);
    for (int i = 0; i < 4; i++) begin
      tb_stream_cfg c = base.fixed_gap_cfg(150, EDGE_GAP, frames);
      case (i)
        0: set_ip_ctrl(c, 14, 0, 1, 0);
        1: set_ip_ctrl(c, 46, 0, 1);
        2: set_ip_ctrl(c, 14, 0, 1);
        default: set_stack(c, 6, 0);
      endcase
      if (i == 2) c.word[W_TPL_BASE] = SLOT_ICMP;
      env.program_stream(stream, c);
      streams.push_back(stream++);
    end

    // a 64-byte frame whose field lies past L-5, and two frames that share a word, the second
    // keyed 12 bytes after the end of the first
    begin
      tb_stream_cfg c = base.fixed_gap_cfg(64, EDGE_GAP, frames);
      set_stack(c, 11);
      env.program_stream(stream, c);
      streams.push_back(stream++);
      skipped += frames;
      for (int i = 0; i < 2; i++) begin
        c = base.fixed_gap_cfg(100, EDGE_GAP, frames);
        set_stack(c, 0);
        env.program_stream(stream, c);
        if (i == 1) pair_stream = stream;
        streams.push_back(stream++);
        validated += frames;
      end
    end

    // modifiers on the protocol, the UDP length and the checksum field: the sum takes the
    // protocol read before them, the length is written over them and the field at launch
    begin
      tb_stream_cfg c = base.fixed_gap_cfg(180, EDGE_GAP, frames);
      set_stack(c, 0);
      base.set_modifier(c, 0, MOD_INCREMENT, 39, 16, 16'h1234, 16'hFFFF, 1);
      base.set_modifier(c, 1, MOD_RANDOM, 41, 16, 32'h77, 0, 0, 32'hFFFF);
      env.program_stream(stream, c);
      streams.push_back(stream++);
      validated += frames;
      c = base.fixed_gap_cfg(180, EDGE_GAP, frames);
      set_stack(c, 2);
      base.set_modifier(c, 0, MOD_INCREMENT, 27, 8, 6, 6, 0);
      env.program_stream(stream, c);
      streams.push_back(stream++);
    end

    env.regs.commit_streams();
    foreach (streams[i]) begin
      // the first of the pair starts at a word, so the second starts in its last word
      if (streams[i] == pair_stream) offsets.push_back(offsets[i-1] + 120);
      else if (streams[i] == pair_stream - 1) offsets.push_back(longint'(i) * 1024);
      else offsets.push_back(longint'(i) * 1000);
      counts.push_back(env.model.cfg[streams[i]].word[W_REPEAT]);
    end
    start_all(streams, offsets, counts);
    env.drain(200000);
    env.print_tx_summary();
    check_transport_totals(validated, skipped);
    tb_report::check(env.tx_sb.csum_events["udp_ffff"] >= 2 * frames, $sformatf(
                     "[l4] %0d UDP checksums of 0xFFFF", env.tx_sb.csum_events["udp_ffff"]));
    check_events();
    env.check_port_counters();
  endtask

  // 3. 64-BYTE FRAMES OF EVERY STACK AT LINE RATE
  // Twelve streams of 64-byte frames with an end signature, one a stack, keyed 84 bytes apart
  // so that together they fill the port at the 12-byte gap. No 64-byte frame can carry both a
  // correct checksum and its signature, so every frame is counted in TX_CSUM_SKIP, and every
  // frame reaches the analyzer once.
  task test_dr_c2_line_rate();
    int streams[$];
    longint unsigned offsets[$];
    int counts[$];
    int frames;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 200;
    stack_setup();
    env.channel.delay_columns = 400;
    env.channel.check_exact   = 1;
    for (int stack = 0; stack < STACKS; stack++) begin
      tb_stream_cfg c = base.fixed_gap_cfg(64, STACKS * 84 - 72, frames);
      set_stack(c, stack);
      env.program_stream(stack, c);
      streams.push_back(stack);
      offsets.push_back(longint'(84 * stack));
      counts.push_back(frames);
    end
    env.regs.commit_streams();
    start_all(streams, offsets, counts);
    env.drain(frames * STACKS * 84 / 16 + 20000);
    env.print_tx_summary();
    check_transport_totals(0, STACKS * frames);
    tb_report::check(
        env.tx_sb.idle_bytes >= longint'(12) * (STACKS * frames - 1) - 7 &&
                         env.tx_sb.idle_bytes <= longint'(12) * (STACKS * frames - 1) + 7,
        $sformatf(
        "[l4] %0d idle bytes between %0d frames at the 12-byte gap",
        env.tx_sb.idle_bytes,
        STACKS * frames
        ));
    for (int stack = 0; stack < STACKS; stack++) begin
      env.check_stream_results(stack, 1);
      tb_report::check(env.model.rx_state[stack].in_order == 48'(frames), $sformatf(
                       "[l4] stream %0d: %0d frames in order, sent %0d",
                       stack,
                       env.model.rx_state[stack].in_order,
                       frames
                       ));
    end
    env.check_port_counters();
  endtask

  // 4. END SIGNATURES ON LONG FRAMES (DR-C1)
  // 1,518- and 9,216-byte frames of every stack with the signature at the end, started in every
  // column: the checksum, written near the start, covers the stamp and CRC written hundreds of
  // words later. Checked against the model, by the receiver's sum and by tshark.
  task test_long_end();
    int streams[$];
    longint unsigned offsets[$];
    int counts[$];
    int frames = 3;
    stack_setup();
    env.channel.delay_columns = 1300;  // longer than a 9,216-byte frame
    env.channel.check_exact   = 1;
    env.tx_sb.open_pcap({env.out_dir, "/dr_c1_long_end.pcap"}, {env.out_dir, "/dr_c1_long_end.list"
                        });
    for (int s = 0; s < 2 * STACKS; s++) begin
      int length = (s < STACKS) ? 1518 : 9215 + s % 2;
      tb_stream_cfg c = base.fixed_gap_cfg(length, 2 * STACKS * 9300, frames, 32'(1000 * s));
      c.word[W_BLD_CTRL][3:2] = s % 2;
      set_stack(c, s % STACKS);
      env.program_stream(s, c);
      streams.push_back(s);
      offsets.push_back(longint'(9300 * s + 8 * (s % 4)));
      counts.push_back(frames);
    end
    env.regs.commit_streams();
    start_all(streams, offsets, counts);
    env.drain(200000);
    env.tx_sb.close_pcap();
    env.print_tx_summary();
    check_transport_totals(2 * STACKS * frames, 0);
    for (int s = 0; s < 2 * STACKS; s++) env.check_stream_results(s, 0);
    env.check_port_counters();
  endtask

  // 5. A TRANSMIT RESET AND COMMITS IN FLIGHT
  // A reset cuts a 9,216-byte frame, and the next frame after the restart is correct. Then
  // commits switch the correction and the stack of two streams while many of their frames
  // are released: every frame must be built whole from the bank it was generated with.
  task test_commit_reset();
    tb_seq_checker follower;
    tb_stream_cfg a;
    tb_stream_cfg b;
    longint unsigned key;
    int unsigned aborted_before;
    stack_setup();
    loop_off();

    // reset in mid-frame
    a = base.fixed_gap_cfg(9216, 12, 0, 0);
    set_stack(a, 8);
    env.program_stream(0, a);
    env.regs.commit_streams();
    key = env.safe_start_key();
    base.expect_streams('{0}, '{key}, '{1000});
    env.start_stream(0, key);
    while (env.tx_sb.matched < 2) env.wait_cycles(1);
    env.wait_cycles($urandom_range(20, 250));
    aborted_before = env.tx_mon.aborted;
    env.regs.write(REG_CTRL, 1);
    env.wait_cycles(40);
    tb_report::check(env.tx_mon.aborted == aborted_before + 1, "[l4] the reset cut no frame");
    if (env.tx_mon.aborted == aborted_before + 1) begin
      tb_tx_desc d = env.tx_sb.expected[0];
      env.model.counter[PC_TX_FRAMES]++;
      env.model.counter[PC_TX_BYTES] += d.len;
      env.model.an.tx_frame(d.len, env.tx_mon.start_cycle);
    end
    env.tx_sb.expected = {};
    env.tx_sb.reset_port();
    env.regs.write(REG_CTRL, 0);
    env.wait_cycles(300);
    tb_report::check(env.tx_sb.unexpected == 0, "frames after TX_RESET without a start");
    a.word[W_REPEAT] = 3;
    env.program_stream(0, a);
    env.regs.commit_streams();
    key = env.safe_start_key();
    base.expect_streams('{0}, '{key}, '{3});
    env.start_stream(0, key);
    env.drain(20000);
    env.print_tx_summary();
    check_transport_totals(5, 0);
    env.check_port_counters();

    // commits in flight, followed frame by frame
    follower = new(env.model);
    env.tx_mon.sinks.delete();
    env.tx_mon.sinks.push_back(follower);
    a = new();
    a.set_rate(800, 0, 0, 601);
    a.word[W_FIRST_SEQ] = 500;
    a.set_builder(1, 1, 1, 0, 0, 0, 31'h3A5);
    set_stack(a, 0);
    env.program_stream(1, a);
    b = new();
    b.set_rate(2100, 0, 0, 300);
    b.word[W_FIRST_SEQ] = 9000;
    b.set_builder(1, 0, 0, 0, 0, 0, 31'h0);
    set_stack(b, 11, 0);
    b.word[W_SIG_OFFSET] = stack_tpl_len(11) + 5;
    env.program_stream(2, b);
    env.regs.commit_streams();
    key = env.safe_start_key();
    env.start_stream(1, key);
    env.start_stream(2, key + 40);
    follower.expect_stream(1, 500, a);
    follower.expect_stream(2, 9000, b);
    env.wait_cycles(2000);
    for (int round = 0; round < 3; round++) begin
      tb_stream_cfg a2 = a.copy();
      tb_stream_cfg b2 = b.copy();
      case (round)
        0: begin
          a2.word[W_IP_CTRL][2] = 0;
          b2.word[W_IP_CTRL][2] = 1;
        end
        1: begin
          set_stack(a2, 3);
          set_stack(b2, 6);
        end
        default: begin
          a2.word[W_IP_CTRL][0] = 0;
          set_stack(b2, 9);
          b2.word[W_LEN_A] = 333;
          b2.word[W_LEN_B] = 333;
        end
      endcase
      env.program_stream(1, a2);
      env.program_stream(2, b2);
      env.regs.write(REG_CMD, CMD_STREAM_COMMIT);
      follower.new_config(1, a2);
      follower.new_config(2, b2);
      env.regs.wait_commit_idle();
      env.wait_cycles(2500);
      a = a2;
      b = b2;
    end
    env.regs.stream_cmd(1, STREAM_OP_STOP);
    env.regs.stream_cmd(2, STREAM_OP_STOP);
    env.wait_cycles(2000);
    follower.report();
    tb_report::check(follower.unmatched == 0, "frames matched no stream");
    tb_report::check(follower.switches[1] == 3 && follower.switches[2] == 3, $sformatf(
                     "configuration switches %0d and %0d, expected 3 and 3",
                     follower.switches[1],
                     follower.switches[2]
                     ));
    tb_report::check(follower.csum_checked > 20 && follower.csum_errors == 0, $sformatf(
                     "[l4] follower validated %0d transport checksums, %0d failed",
                     follower.csum_checked,
                     follower.csum_errors
                     ));
  endtask

  // 6. STAMPS
  // Three streams of other stacks with signatures at even and odd offsets, while the increment
  // runs 90 ppm fast and slow, slews both ways, and the seconds roll over at launch, once
  // through the 32-bit wrap. Every command is placed by a PPS capture between two frames, so
  // every stamp, and the checksum over it, is known exactly.
  task test_stamps();
    int streams[$] = '{0, 1, 2};
    longint unsigned offsets[$];
    int counts[$];
    int period = 19200;  // bytes, a frame every 200 cycles
    int frames = 45;
    int lengths[3] = '{128, 200, 131};
    int stacks[3] = '{0, 7, 10};
    bit [31:0] ppm_frac = 32'd989_560;  // 90 ppm of 2.56 ns
    bit [31:0] nominal_frac = 32'h8F5C_28F6;
    bit [31:0] seconds[$];
    int rollovers = 0;
    stack_setup();
    loop_off();
    env.tx_sb.keep_stamps = 1;
    for (int s = 0; s < 3; s++) begin
      tb_stream_cfg c = base.fixed_gap_cfg(lengths[s], period - 8 - lengths[s], frames);
      set_stack(c, stacks[s]);
      if (s == 1) begin
        c.word[W_BLD_CTRL][1] = 0;  // from the start, on the last byte of the TCP header
        c.word[W_SIG_OFFSET]  = stack_u(stacks[s]) + 19;
      end
      if (s == 2) c.word[W_SIG_OFFSET] = 2;  // an odd position in a frame of odd length
      env.program_stream(s, c);
      offsets.push_back(longint'(period / 3 * s));
      counts.push_back(frames);
    end
    env.regs.commit_streams();
    start_all(streams, offsets, counts);
    while (env.tx_sb.matched < 6) env.wait_cycles(1);

    // increments of +90 and -90 ppm
    for (int i = 0; i < 2; i++) begin
      bit [31:0] frac = (i == 0) ? nominal_frac + ppm_frac : nominal_frac - ppm_frac;
      between_frames();
      env.regs.write(REG_TOD_INC_FRAC, frac);
      env.tod.pend(tb_tod_model::CMD_INC, env.bus.last_write_addr_cycle,
                   env.bus.last_write_resp_cycle + 16, longint'({32'd2, frac}), 0);
      env.wait_cycles(20);
      base.pps_pulse();
      wait_frames(15);
    end

    // slews both ways, each over several frames
    between_frames();
    env.regs.write(REG_TOD_SLEW_FRAC, 32'h0800_0000);
    env.regs.write(REG_TOD_SLEW_CYCLES, 3000);
    base.tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, 64'sh0800_0000, 3000);
    env.wait_cycles(20);
    base.pps_pulse();
    wait_frames(15);
    between_frames();
    env.regs.write(REG_TOD_SLEW_FRAC, 32'hF000_0000);
    env.regs.write(REG_TOD_SLEW_CYCLES, 2000);
    base.tod_command(tb_tod_model::CMD_SLEW, TOD_CMD_SLEW, -64'sh1000_0000, 2000);
    env.wait_cycles(20);
    base.pps_pulse();
    wait_frames(15);

    // the seconds roll over at launch, through the 32-bit wrap and once more
    for (int i = 0; i < 2; i++) begin
      longint unsigned sec = (i == 0) ? 64'hFFFF_FFFF : 64'd41;
      longint unsigned ns = NS_PER_SEC - 5000;
      between_frames();
      env.regs.write(REG_TOD_SET_SEC, 32'(sec));
      env.regs.write(REG_TOD_SET_NS, 32'(ns));
      base.tod_command(tb_tod_model::CMD_SET, TOD_CMD_SET, longint'(sec), longint'(ns));
      env.wait_cycles(20);
      base.pps_pulse();
      wait_frames(15);
    end
    env.drain(100000);
    env.print_tx_summary();

    // stamps on both sides of each rollover
    foreach (env.tx_sb.stamp_seconds[i])
      if (i > 0 && env.tx_sb.stamp_seconds[i] == env.tx_sb.stamp_seconds[i-1] + 1) rollovers++;
    $display("[l4] the stamp seconds rolled over %0d times between frames", rollovers);
    tb_report::check(rollovers == 2, "[l4] the seconds did not roll over twice at launch");
    check_transport_totals(3 * frames, 0);
    env.check_port_counters();
  endtask

  // Returns just after a frame has left, so that a command and its PPS capture fit before the
  // next frame starts
  task between_frames();
    int unsigned seen = env.tx_sb.matched;
    while (env.tx_sb.matched == seen) env.wait_cycles(1);
    env.wait_cycles(2);
  endtask

  task wait_frames(int count);
    int unsigned seen = env.tx_sb.matched;
    while (env.tx_sb.matched < seen + count) env.wait_cycles(1);
  endtask
endclass
