// Testbench of the frame builder and the signature inserter.

module tb_fbld;

  import vt_pkg::*;

  // SETTINGS
  localparam int TPL_BYTES = 131072;
  localparam int TPL_USED_ROWS = 300;  // rows that stream templates may use
  localparam int SCRATCH_ROW = 1500;  // rows the host rewrites under traffic
  localparam int TPL_ROW_COUNT = 2048;
  localparam int TPL_TOP_ROWS = 8;  // last rows, loaded for a template that wraps
  localparam int TPL_TOP_ROW = TPL_ROW_COUNT - TPL_TOP_ROWS;
  localparam int TPL_LOAD_WORDS = (TPL_USED_ROWS + TPL_TOP_ROWS) * 16;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int WIN_WAIT_MAX = 4;
  localparam int CRAFT4_ROWS = 32;  // rows 0 to 31 hold Ethernet, IPv4 and UDP or TCP headers
  localparam int CRAFT6_TEMPLATES = 16;  // then two rows each of Ethernet, IPv6 and UDP or TCP
  localparam int CRAFT_ROWS = CRAFT4_ROWS + 2 * CRAFT6_TEMPLATES;
  localparam int ZERO_ROW = 30;  // header whose corrected checksum is 0x0000
  localparam int ONES_ROW = 31;  // header whose corrected checksum is 0xFFFF
  localparam int CORNER_LEN = 100;

  // STREAM CONFIGURATION MODEL
  typedef struct {
    int unsigned mode;
    int unsigned last;
    int unsigned width;  // field bits minus 1
    bit [31:0]   mask;
    bit [31:0]   start;
    bit [31:0]   limit;
    bit [31:0]   step;
  } mod_cfg_model_t;

  typedef struct {
    bit             sig_en;
    bit             sig_from_end;
    bit             prbs;
    bit             payload_high;     // PAYLOAD codes 2 and 3, which act as 0
    bit             fcs_err;
    int unsigned    tpl_base;
    int unsigned    tpl_len;
    int unsigned    sig_offset;
    bit [30:0]      prbs_seed;
    bit             ip_en;
    bit             ip_v6;
    bit             l4_en;
    int unsigned    ip_offset;
    mod_cfg_model_t mods[MOD_COUNT];
  } stream_cfg_t;

  // EXPECTED FRAME
  class frame_exp;
    tx_desc_t            desc;
    byte unsigned        data      [];
    bit                  fcs_err;
    bit                  sig_valid;
    bit                  nofit;
    int                  sig_pos;
    bit           [31:0] crc_part;
    l4_info_t            l4;
  endclass

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT SIGNALS
  logic        desc_valid;
  tx_desc_t    desc;
  logic        desc_ready;
  tbl_req_t    tbl_req;
  tbl_rsp_t    tbl_rsp;
  logic        cfg_done_valid;
  logic        cfg_done_bank;
  win_req_t    win_req;
  win_rsp_t    win_rsp;
  logic        bld_valid;
  beat_t       bld_beat;
  frame_info_t bld_info;
  logic        bld_ready;
  logic        out_valid;
  beat_t       out_beat;
  frame_info_t out_info;
  logic        out_ready;
  logic        nofit;

  vt_fbld u_fbld (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc),
      .o_desc_ready    (desc_ready),
      .o_tbl_req       (tbl_req),
      .i_tbl_rsp       (tbl_rsp),
      .o_cfg_done_valid(cfg_done_valid),
      .o_cfg_done_bank (cfg_done_bank),
      .i_tpl_win_req   (win_req),
      .o_tpl_win_rsp   (win_rsp),
      .o_beat_valid    (bld_valid),
      .o_beat          (bld_beat),
      .o_info          (bld_info),
      .i_beat_ready    (bld_ready)
  );

  vt_sig_ins u_sig_ins (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(bld_valid),
      .i_beat      (bld_beat),
      .i_info      (bld_info),
      .o_beat_ready(bld_ready),
      .o_beat_valid(out_valid),
      .o_beat      (out_beat),
      .o_info      (out_info),
      .i_beat_ready(out_ready),
      .o_nofit     (nofit)
  );

  // TEST CONTROLS
  int unsigned tbl_ready_pct;
  int unsigned ready_pct;
  int unsigned desc_pct;
  int unsigned win_pct;
  int unsigned len_kind;  // 0 mixed, 1 only 64 (one beat), 2 only 69 (two beats), 3 CORNER_LEN
  bit gen_stop;
  int unsigned gen_goal;
  int unsigned gen_count;
  bit arm_after_reset;
  int unsigned win_mode;  // 0 off, 1 template load, 2 random
  int unsigned load_word;
  bit win_scratch_only;
  int unsigned win_wait;
  int unsigned stream_lo;
  int unsigned stream_hi;
  int unsigned stall_per_mille;  // chance per cycle of a long output stall
  int unsigned stall_left;
  int unsigned desc_waits;  // cycles with a descriptor held off by full queues
  int unsigned reset_takes;  // descriptors handed over in reset
  int unsigned skid_loads;  // beats the inserter took while its output stalled
  int errors;

  // MODELS
  stream_cfg_t cfg_tbl[2][TX_STREAMS];
  byte unsigned tpl_mem[TPL_BYTES];
  bit tpl_known[TPL_BYTES/4];
  frame_exp exp_q[$];
  int unsigned accepted[2];
  int unsigned done_seen[2];
  int unsigned frames_out;
  int unsigned nofit_seen;
  int unsigned nofit_exp;
  int unsigned sig_written;
  int unsigned straddled;
  int unsigned one_byte_tail;
  int unsigned tpl_wraps;
  int unsigned win_reads;
  int unsigned win_writes;
  bit [31:0] next_seq[TX_STREAMS];
  bit [31:0] next_index[TX_STREAMS];
  bit [TX_STREAMS-1:0] started;
  int unsigned index_wraps;  // frames numbered 0 after the first
  bit [31:0] mod_state[TX_STREAMS][MOD_COUNT];
  int unsigned mod_wraps[MOD_COUNT];  // increment and decrement wraps, random draws, overlaps
  int unsigned restarts;
  byte unsigned craft[CRAFT_ROWS*64];
  bit craft_valid[CRAFT_ROWS];  // template checksum correct
  int unsigned ip_frames;
  int unsigned udp_frames;
  int unsigned udp_late;  // UDP lengths past byte 63
  int unsigned ip6_frames;
  int unsigned l4_checked;
  int unsigned ip_validated;
  int unsigned checksum_zero;
  int unsigned checksum_ones;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int unsigned urange(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // REFERENCE CRC-32 (bit serial, reflected, as zlib)
  function automatic bit [31:0] crc32_bytes(input byte unsigned bytes[]);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[index]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ bytes[index][bit_index]) begin
          crc = (crc >> 1) ^ 32'hEDB8_8320;
        end else begin
          crc = crc >> 1;
        end
      end
    end
    return ~crc;
  endfunction

  // STREAM TABLE ROW
  function automatic logic [TBL_ROW_W-1:0] encode_row(input stream_cfg_t cfg);
    logic [TBL_ROW_W-1:0] row;
    for (int word = 0; word < 32; word++) begin
      row[32*word+:32] = $urandom;
    end
    row[4:0] = {cfg.fcs_err, cfg.payload_high, cfg.prbs, cfg.sig_from_end, cfg.sig_en};
    row[32+:11] = 11'(cfg.tpl_base);
    row[64+:14] = 14'(cfg.tpl_len);
    row[96+:14] = 14'(cfg.sig_offset);
    row[128+:31] = cfg.prbs_seed;
    row[160+:32] = {
      $urandom, 2'b00, 6'(cfg.ip_offset), 5'($urandom), cfg.l4_en, cfg.ip_v6, cfg.ip_en
    };
    for (int index = 0; index < MOD_COUNT; index++) begin
      row[32*(6+index)+:32] = {
        11'($urandom),
        5'(cfg.mods[index].width),
        2'($urandom),
        6'(cfg.mods[index].last),
        6'($urandom),
        2'(cfg.mods[index].mode)
      };
      row[32*(10+index)+:32] = cfg.mods[index].mask;
      row[32*(16+4*index)+:32] = cfg.mods[index].start;
      row[32*(17+4*index)+:32] = cfg.mods[index].limit;
      row[32*(18+4*index)+:32] = cfg.mods[index].step;
      row[32*(19+4*index)+:32] = $urandom;
    end
    return row;
  endfunction

  function automatic stream_cfg_t random_cfg();
    stream_cfg_t cfg;
    cfg.sig_en = ($urandom % 100) < 75;
    cfg.sig_from_end = 1'($urandom % 2);
    cfg.prbs = 1'($urandom % 2);
    cfg.payload_high = ($urandom % 8) == 0;
    cfg.fcs_err = ($urandom % 100) < 20;
    case ($urandom % 5)
      0: cfg.tpl_len = 0;
      1: cfg.tpl_len = urange(1, 63);
      2: cfg.tpl_len = urange(64, 200);
      3: cfg.tpl_len = urange(200, 9300);
      default: cfg.tpl_len = urange(14, 90);
    endcase
    cfg.tpl_base = urange(0, TPL_USED_ROWS - 1 - (cfg.tpl_len + 63) / 64);
    case ($urandom % 6)
      0: cfg.sig_offset = urange(0, 3);
      1: cfg.sig_offset = urange(0, 120);
      2: cfg.sig_offset = urange(40, 70);
      3: cfg.sig_offset = urange(100, 9300);
      4: cfg.sig_offset = 16383 - urange(0, 3);
      default: cfg.sig_offset = urange(0, 44);
    endcase
    cfg.prbs_seed = (($urandom % 8) == 0) ? 31'h0 : 31'($urandom);
    cfg.ip_en = 1'b0;
    cfg.ip_v6 = 1'($urandom % 8 == 0);
    cfg.l4_en = 1'($urandom % 2);
    cfg.ip_offset = 14;
    if ($urandom % 100 < 45) begin
      cfg.ip_en = 1'b1;
      if (cfg.tpl_len > 1000) begin
        cfg.tpl_len = urange(0, 200);
      end
      cfg.tpl_base  = urange(0, CRAFT4_ROWS - 5);
      cfg.ip_offset = 14 + 4 * (cfg.tpl_base % 3);
      cfg.ip_v6     = 1'b0;
      if ($urandom % 100 < 40) begin
        int unsigned template;
        template      = urange(0, CRAFT6_TEMPLATES - 1);
        cfg.tpl_base  = CRAFT4_ROWS + 2 * template;
        cfg.ip_offset = 14 + 4 * (template % 3);
        cfg.ip_v6     = 1'b1;
      end
      case ($urandom % 10)
        0: cfg.ip_offset = urange(0, 63);
        1: cfg.ip_offset = cfg.ip_offset + 1;
        default: begin
        end
      endcase
    end
    for (int index = 0; index < MOD_COUNT; index++) begin
      cfg.mods[index] = random_mod();
    end
    return cfg;
  endfunction

  // Ranges are kept short so that increments and decrements wrap often.
  function automatic mod_cfg_model_t random_mod();
    mod_cfg_model_t mod;
    mod.mode = ($urandom % 5 == 0) ? 0 : urange(1, 3);
    mod.last = ($urandom % 4 == 0) ? urange(0, 3) : urange(0, 63);
    case ($urandom % 4)
      0: mod.width = 31;
      1: mod.width = urange(0, 7);
      default: mod.width = urange(0, 31);
    endcase
    mod.mask  = $urandom;
    mod.start = $urandom;
    mod.step  = ($urandom % 4 == 0) ? $urandom : urange(0, 5);
    case ($urandom % 4)
      0: mod.limit = $urandom;
      1: mod.limit = mod.start + mod.step * urange(0, 6);
      2: mod.limit = mod.start - mod.step * urange(0, 6);
      default: mod.limit = mod.start + urange(0, 20) - 10;
    endcase
    if ($urandom % 8 == 0) begin
      mod.start = 0;
    end
    return mod;
  endfunction

  // MODIFIER MODEL
  function automatic bit [31:0] rand_steps(input bit [31:0] state);
    bit feedback;
    if (state == 0) begin
      state = '1;
    end
    for (int step = 0; step < 32; step++) begin
      feedback = state[31] ^ state[21] ^ state[1] ^ state[0];
      state = {state[30:0], feedback};
    end
    return state;
  endfunction

  function automatic bit [31:0] mod_next(input mod_cfg_model_t mod, input bit [31:0] previous,
                                         input bit first, inout int unsigned wraps);
    longint unsigned field;
    longint unsigned value;
    longint unsigned start;
    longint unsigned limit;
    longint unsigned step;
    field = (64'd1 << (mod.width + 1)) - 1;
    value = previous & field;
    start = mod.start & field;
    limit = mod.limit & field;
    step  = mod.step & field;
    if (first) begin
      if (mod.mode == 3) begin
        return (mod.start == 0) ? 32'hFFFF_FFFF : mod.start;
      end
      return 32'(start);
    end
    case (mod.mode)
      1: begin
        if (value + step > limit) begin
          wraps++;
          return 32'(start);
        end
        return 32'(value + step);
      end
      2: begin
        if (value < limit + step) begin
          wraps++;
          return 32'(start);
        end
        return 32'(value - step);
      end
      3: return rand_steps(previous);
      default: return previous;
    endcase
  endfunction

  function automatic void apply_mods(input tx_desc_t d, input stream_cfg_t cfg,
                                     ref byte unsigned data[]);
    bit written[64];
    for (int index = 0; index < MOD_COUNT; index++) begin
      mod_cfg_model_t mod;
      mod = cfg.mods[index];
      mod_state[d.stream][index] =
          mod_next(mod, mod_state[d.stream][index], d.first, mod_wraps[mod.mode]);
      if (mod.mode == 0) begin
        continue;
      end
      for (int bit_index = 0; bit_index <= int'(mod.width); bit_index++) begin
        int position;
        position = int'(mod.last) - bit_index / 8;
        if (position < 0 || position >= data.size()) begin
          continue;
        end
        if (mod.mode == 3 && !mod.mask[bit_index]) begin
          continue;
        end
        if (written[position]) begin
          mod_wraps[0]++;
        end
        data[position][bit_index%8] = mod_state[d.stream][index][bit_index];
      end
      for (int bit_index = 0; bit_index <= int'(mod.width); bit_index += 8) begin
        if (int'(mod.last) - bit_index / 8 >= 0) begin
          written[int'(mod.last)-bit_index/8] = 1'b1;
        end
      end
    end
  endfunction

  // IPV4 MODEL
  function automatic bit [15:0] word_at(const ref byte unsigned data[], input int first);
    return {data[first], data[first+1]};
  endfunction

  function automatic void put_word(ref byte unsigned data[], input int first,
                                   input bit [15:0] value);
    if (first < data.size()) begin
      data[first] = value[15:8];
    end
    if (first + 1 < data.size()) begin
      data[first+1] = value[7:0];
    end
  endfunction

  // One's complement sum as the specification states it: zero only when the
  // integer sum is zero, otherwise 1 to 0xFFFF modulo 0xFFFF.
  function automatic bit [15:0] ones_sum(input longint unsigned total);
    if (total == 0) begin
      return 16'h0000;
    end
    return 16'(((total - 1) % 64'hFFFF) + 1);
  endfunction

  function automatic void apply_ip(input tx_desc_t d, input stream_cfg_t cfg,
                                   const ref byte unsigned orig[], ref byte unsigned data[],
                                   output l4_info_t l4);
    int offset;
    int ihl;
    int header;
    int udp;
    int body;
    int proto;
    longint unsigned total;
    bit [15:0] checksum;
    bit [15:0] inverted;
    offset = int'(cfg.ip_offset) & ~1;
    body   = data.size();
    l4     = '0;
    if (!cfg.ip_en || offset > 44) begin
      return;
    end
    ip_frames++;
    ihl = orig[offset] & 8'h0F;
    if (ihl < 5) begin
      ihl = 5;
    end
    header = cfg.ip_v6 ? 40 : 4 * ihl;
    proto = cfg.ip_v6 ? orig[offset+6] : orig[offset+9];
    udp = offset + header;
    l4.v6 = cfg.ip_v6;
    l4.l3_pos = HDR_POS_W'(offset);
    l4.l4_pos = HDR_POS_W'(udp);
    if (cfg.l4_en && proto == 17) begin
      l4.kind = L4_UDP;
    end else if (cfg.l4_en && proto == 6) begin
      l4.kind = L4_TCP;
    end
    if (cfg.ip_v6) begin
      ip6_frames++;
      put_word(data, offset + 4, 16'(int'(d.len) - 44 - offset));
    end else begin
      put_word(data, offset + 2, 16'(int'(d.len) - 4 - offset));
    end
    if (proto == 17) begin
      put_word(data, udp + 4, 16'(int'(d.len) - 4 - udp));
      if (udp + 5 < body) begin
        udp_frames++;
      end
      if (udp + 4 >= 64 && udp + 5 < body) begin
        udp_late++;
      end
    end
    if (cfg.ip_v6) begin
      return;
    end
    inverted = ~word_at(orig, offset + 10);
    total = 64'(inverted);
    for (int index = 0; index < header / 2; index++) begin
      int first;
      first = offset + 2 * index;
      if (index == 5 || first + 1 > 63 || first + 1 > body - 1) begin
        continue;
      end
      if (word_at(orig, first) != word_at(data, first)) begin
        inverted = ~word_at(orig, first);
        total += 64'(inverted) + 64'(word_at(data, first));
      end
    end
    checksum = ~ones_sum(total);
    put_word(data, offset + 10, checksum);
    if (checksum == 16'h0000) begin
      checksum_zero++;
    end
    if (checksum == 16'hFFFF) begin
      checksum_ones++;
    end
  endfunction

  // A header that was valid in the template must validate after the
  // correction, checked by a full sum independent of the incremental rule.
  function automatic void check_ip_valid(input stream_cfg_t cfg, const ref byte unsigned data[]);
    int offset;
    int header;
    longint unsigned total;
    offset = int'(cfg.ip_offset) & ~1;
    if (!cfg.ip_en || cfg.ip_v6 || offset > 44 || cfg.tpl_len < 64 || cfg.tpl_base >= CRAFT4_ROWS ||
        !craft_valid[cfg.tpl_base] ||
        (offset != 14 + 4 * (cfg.tpl_base % 3) && cfg.tpl_base != ZERO_ROW)) begin
      return;
    end
    header = 4 * (craft[64*cfg.tpl_base+offset] & 8'h0F);
    if (header < 20 || offset + header > 64 || offset + header > data.size()) begin
      return;
    end
    total = 0;
    for (int index = 0; index < header; index += 2) begin
      total += word_at(data, offset + index);
    end
    if (ones_sum(total) != 16'hFFFF) begin
      fail($sformatf("IPv4 header at %0d does not validate (sum %04x)", offset, ones_sum(total)));
    end
    ip_validated++;
  endfunction

  // Random bytes, then one VLAN tag for an L3 offset of 18 or two for 22,
  // and the EtherType in front of the L3 header.
  function automatic void craft_l2(input int base, input int size, input int offset,
                                   input bit [15:0] ether_type);
    for (int index = 0; index < size; index++) begin
      craft[base+index] = $urandom;
    end
    if (offset > 14) begin
      craft[base+12] = 8'h81;
      craft[base+13] = 8'h00;
    end
    if (offset > 18) begin
      craft[base+12] = 8'h88;
      craft[base+13] = 8'hA8;
      craft[base+16] = 8'h81;
      craft[base+17] = 8'h00;
    end
    craft[base+offset-2] = ether_type[15:8];
    craft[base+offset-1] = ether_type[7:0];
  endfunction

  // Ethernet, up to two VLAN tags, IPv4 with options now and then, and UDP or
  // TCP. Most rows carry a correct checksum.
  function automatic void craft_rows();
    for (int row = 0; row < CRAFT4_ROWS; row++) begin
      int base;
      int offset;
      int ihl;
      longint unsigned total;
      bit [15:0] checksum;
      base   = 64 * row;
      offset = 14 + 4 * (row % 3);
      craft_l2(base, 64, offset, 16'h0800);
      ihl = (row % 5 == 4) ? urange(6, 7) : 5;
      craft[base+offset] = 8'(8'h40 | ihl);
      if (row % 11 == 10) begin
        craft[base+offset] = 8'h42;
      end
      craft[base+offset+9]  = (row % 4 == 3) ? 8'd6 : 8'd17;
      craft[base+offset+10] = 8'h00;
      craft[base+offset+11] = 8'h00;
      if (row == ZERO_ROW || row == ONES_ROW) begin
        craft_corner(row);
        continue;
      end
      if (offset + 4 * ihl + 8 <= 64) begin
        craft[base+offset+4*ihl+6] = 8'h00;
        craft[base+offset+4*ihl+7] = 8'h00;
      end
      total = 0;
      for (int index = 0; index < 4 * ihl; index += 2) begin
        total += {craft[base+offset+index], craft[base+offset+index+1]};
      end
      checksum = ~ones_sum(total);
      craft_valid[row] = (row % 8 != 7) && (ihl >= 5);
      if (row % 8 == 7) begin
        checksum = (row == 7) ? 16'h0000 : 16'hFFFF;
      end
      craft[base+offset+10] = checksum[15:8];
      craft[base+offset+11] = checksum[7:0];
    end
  endfunction

  // Ethernet, up to two VLAN tags, the fixed IPv6 header and UDP, TCP or
  // another next header, over two rows.
  function automatic void craft6_rows();
    for (int template = 0; template < CRAFT6_TEMPLATES; template++) begin
      int base;
      int offset;
      base   = 64 * (CRAFT4_ROWS + 2 * template);
      offset = 14 + 4 * (template % 3);
      craft_l2(base, 128, offset, 16'h86DD);
      craft[base+offset]   = 8'h60;
      craft[base+offset+6] = (template % 4 == 3) ? 8'd6 : (template % 8 == 5) ? 8'd58 : 8'd17;
    end
  endfunction

  // ZERO_ROW: the header after the length correction sums to 0 modulo 0xFFFF.
  // ONES_ROW: checksum 0xFFFF, total length already right, and only a word
  // going from 0xFFFF to 0x0000.
  function automatic void craft_corner(input int row);
    int base;
    longint unsigned total;
    bit [15:0] checksum;
    bit [15:0] last_word;
    base = 64 * row;
    for (int index = 0; index < 12; index++) begin
      craft[base+index] = $urandom;
    end
    craft[base+12] = 8'h08;
    craft[base+13] = 8'h00;
    craft[base+14] = 8'h45;
    if (row == ONES_ROW) begin
      craft[base+16]   = 8'(CORNER_LEN - 18 >> 8);
      craft[base+17]   = 8'(CORNER_LEN - 18);
      craft[base+18]   = 8'hFF;
      craft[base+19]   = 8'hFF;
      craft[base+24]   = 8'hFF;
      craft[base+25]   = 8'hFF;
      craft_valid[row] = 1'b0;
      return;
    end
    craft[base+16] = 8'h00;
    craft[base+17] = 8'h00;
    total = 16'(CORNER_LEN - 18);
    for (int index = 0; index < 18; index += 2) begin
      if (index != 2 && index != 10) begin
        total += {craft[base+14+index], craft[base+14+index+1]};
      end
    end
    last_word = 16'(64'hFFFF - (total % 64'hFFFF));
    craft[base+32] = last_word[15:8];
    craft[base+33] = last_word[7:0];
    total = 0;
    for (int index = 0; index < 20; index += 2) begin
      total += {craft[base+14+index], craft[base+14+index+1]};
    end
    checksum = ~ones_sum(total);
    craft[base+24] = checksum[15:8];
    craft[base+25] = checksum[7:0];
    craft_valid[row] = 1'b1;
  endfunction

  // EXPECTED FRAME MODEL
  function automatic frame_exp build_expected(input tx_desc_t d);
    frame_exp item;
    stream_cfg_t cfg;
    int length;
    int body;
    int tpl_len;
    int pos;
    bit [30:0] state;
    byte unsigned sig[20];
    byte unsigned crc_in[];
    byte unsigned orig[];

    item = new();
    cfg = cfg_tbl[d.bank][d.stream];
    length = int'(d.len);
    body = length - 4;
    item.desc = d;
    item.fcs_err = cfg.fcs_err;
    item.data = new[body];

    // Template, then payload
    tpl_len = (int'(cfg.tpl_len) < body) ? int'(cfg.tpl_len) : body;
    if (64 * cfg.tpl_base + tpl_len > TPL_BYTES) begin
      tpl_wraps++;
    end
    state = (cfg.prbs_seed == 0) ? 31'h7FFF_FFFF : cfg.prbs_seed;
    for (int index = 0; index < body; index++) begin
      if (index < tpl_len) begin
        item.data[index] = tpl_mem[(64*cfg.tpl_base+index)%TPL_BYTES];
      end else if (!cfg.prbs || cfg.payload_high) begin
        item.data[index] = 8'(index);
      end else begin
        byte unsigned value;
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          bit out_bit;
          out_bit = state[30] ^ state[27];
          state = {state[29:0], out_bit};
          value[bit_index] = out_bit;
        end
        item.data[index] = value;
      end
    end

    // Header modifiers, then the IPv4 correction
    orig = item.data;
    apply_mods(d, cfg, item.data);
    apply_ip(d, cfg, orig, item.data, item.l4);
    check_ip_valid(cfg, item.data);

    // Signature
    pos = cfg.sig_from_end ? (length - 24 - int'(cfg.sig_offset)) : int'(cfg.sig_offset);
    item.sig_pos = pos;
    item.sig_valid = cfg.sig_en && (pos >= 0) && (pos + 20 <= length - 4);
    item.nofit = cfg.sig_en && !item.sig_valid;
    if (item.sig_valid) begin
      sig = '{default: 8'h00};
      sig[8] = 8'h00;
      sig[9] = d.stream;
      sig[10] = d.seq[31:24];
      sig[11] = d.seq[23:16];
      sig[12] = d.seq[15:8];
      sig[13] = d.seq[7:0];
      sig[14] = 8'h56;
      sig[15] = 8'h54;
      for (int index = 0; index < 20; index++) begin
        item.data[pos+index] = sig[index];
      end
      crc_in = new[16];
      for (int index = 0; index < 16; index++) begin
        crc_in[index] = sig[index];
      end
      item.crc_part = crc32_bytes(crc_in);
    end
    return item;
  endfunction

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // TABLE PORT MODEL
  // Each bank is ready at random and never while the path is in reset. A
  // request is taken when its bank is ready, and the row follows two cycles
  // later.
  logic                rd_valid_q[TBL_RD_LAT];
  logic [TX_SID_W-1:0] rd_row_q  [TBL_RD_LAT];
  logic                rd_bank_q [TBL_RD_LAT];
  logic [         1:0] tbl_allow;

  always @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      tbl_allow[bank] <= ($urandom % 100) < tbl_ready_pct;
    end
    rd_valid_q[0] <= tbl_req.req && tbl_rsp.ready[tbl_req.bank];
    rd_row_q[0]   <= tbl_req.row;
    rd_bank_q[0]  <= tbl_req.bank;
    for (int stage = 1; stage < TBL_RD_LAT; stage++) begin
      rd_valid_q[stage] <= rd_valid_q[stage-1];
      rd_row_q[stage]   <= rd_row_q[stage-1];
      rd_bank_q[stage]  <= rd_bank_q[stage-1];
    end
  end

  always_comb begin
    tbl_rsp.ready  = rst_n ? tbl_allow : 2'b00;
    tbl_rsp.rvalid = rd_valid_q[TBL_RD_LAT-1];
    tbl_rsp.bank   = rd_bank_q[TBL_RD_LAT-1];
    tbl_rsp.rdata  = '0;
    if (rd_valid_q[TBL_RD_LAT-1]) begin
      tbl_rsp.rdata = encode_row(cfg_tbl[rd_bank_q[TBL_RD_LAT-1]][rd_row_q[TBL_RD_LAT-1]]);
    end
  end

  // DESCRIPTOR SOURCE
  function automatic int unsigned random_len();
    if (len_kind == 1) begin
      return 64;
    end else if (len_kind == 2) begin
      return 69;
    end else if (len_kind == 3) begin
      return CORNER_LEN;
    end
    case ($urandom % 10)
      0, 1, 2: return urange(64, 130);
      3, 4: return urange(130, 700);
      5: return urange(700, 9216);
      6: return 9216 - urange(0, 4);
      default: begin
        int unsigned picks[10] = '{64, 65, 67, 68, 69, 127, 128, 129, 1518, 132};
        return picks[$urandom%10];
      end
    endcase
  endfunction

  function automatic tx_desc_t random_desc();
    tx_desc_t d;
    d.stream = TX_SID_W'(urange(stream_lo, stream_hi));
    d.bank = 1'($urandom % 2);
    d.seq = next_seq[d.stream];
    if ($urandom % 64 == 0) begin
      next_index[d.stream] = 0;
      started[d.stream] = 1'b0;
      restarts++;
    end
    d.first = !started[d.stream];
    started[d.stream] = 1'b1;
    // A start whose frame numbers run through the 32-bit wrap stands for a
    // stream that has sent nearly 2^32 frames: only the first frame seeds
    // the modifiers.
    if (d.first && ($urandom % 4 == 0)) begin
      next_index[d.stream] = 32'hFFFF_FFFF - 32'(urange(0, 40));
    end
    if (!d.first && (next_index[d.stream] == 0)) begin
      index_wraps++;
    end
    d.index = next_index[d.stream];
    next_index[d.stream] = next_index[d.stream] + 1;
    next_seq[d.stream] = next_seq[d.stream] + 1;
    d.len = LEN_W'(random_len());
    d.key = STIME_W'({$urandom, $urandom});
    d.tod_gate = 1'($urandom % 2);
    d.tod_key = {$urandom, $urandom, $urandom};
    return d;
  endfunction

  // A descriptor is offered in reset when armed, so that it is there in the
  // first cycle after the reset ends. One handed over in reset is dropped on
  // both sides, as between the scheduler and the builder, which share their
  // reset, so no frame may come of it.
  always @(posedge clk) begin
    if (!rst_n) begin
      exp_q.delete();
      for (int stream = 0; stream < TX_STREAMS; stream++) begin
        next_index[stream] = 0;
      end
      started  = '0;
      accepted = '{0, 0};
      if (desc_valid && desc_ready) begin
        reset_takes++;
      end
      if (arm_after_reset) begin
        desc_valid <= 1'b1;
        desc <= random_desc();
      end else begin
        desc_valid <= 1'b0;
      end
    end else begin
      if (desc_valid && desc_ready) begin
        exp_q.push_back(build_expected(desc));
        accepted[desc.bank]++;
      end
      if (!desc_valid || desc_ready) begin
        if (!gen_stop && (gen_count < gen_goal) && (($urandom % 100) < desc_pct)) begin
          desc_valid <= 1'b1;
          desc <= random_desc();
          gen_count++;
        end else begin
          desc_valid <= 1'b0;
        end
      end
    end
  end

  // TABLE READ DONE
  always @(posedge clk) begin
    if (!rst_n) begin
      done_seen = '{0, 0};
    end else if (cfg_done_valid) begin
      done_seen[cfg_done_bank]++;
      if (done_seen[cfg_done_bank] > accepted[cfg_done_bank]) begin
        fail("table read done without a descriptor");
      end
    end
  end

  // FIRST CYCLE AFTER RESET
  logic rst_q;

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (rst_n && !rst_q && arm_after_reset) begin
      if (!(desc_valid && desc_ready)) begin
        fail("descriptor not taken in the first cycle after reset");
      end
      if (!win_req.valid) begin
        fail("no window access in the first cycle after reset");
      end
    end
  end

  // HOST WINDOW
  // Mode 1 writes the template rows in order, mode 2 makes random accesses.
  always @(posedge clk) begin
    if (!rst_n) begin
      // A write cut off by the reset may or may not have reached the memory.
      if (win_req.valid && win_req.we) begin
        tpl_known[int'(win_req.addr)/4] = 1'b0;
      end
      win_req.valid <= 1'b0;
      win_wait <= 0;
      if (arm_after_reset) begin
        win_req.valid <= 1'b1;
        win_req.we <= 1'b0;
        win_req.addr <= WIN_AW'(4 * urange(0, TPL_USED_ROWS * 16 - 1));
        win_wait <= 1;
      end
    end else if (win_req.valid) begin
      win_wait <= win_wait + 1;
      if (win_rsp.ack) begin
        int unsigned base;
        base = int'(win_req.addr);
        if (win_rsp.err) begin
          fail("template window answered an error");
        end
        if (win_req.we) begin
          for (int index = 0; index < 4; index++) begin
            tpl_mem[base+index] = win_req.wdata[8*index+:8];
          end
          tpl_known[base/4] = 1'b1;
          win_writes++;
        end else begin
          logic [31:0] expect_word;
          for (int index = 0; index < 4; index++) begin
            expect_word[8*index+:8] = tpl_mem[base+index];
          end
          if (tpl_known[base/4] && (win_rsp.rdata !== expect_word)) begin
            fail(
                $sformatf(
                "template read at 0x%05x: got %08x, expected %08x", base, win_rsp.rdata, expect_word
                ));
          end
          win_reads++;
        end
        win_req.valid <= 1'b0;
        win_wait <= 0;
      end else if (win_wait >= WIN_WAIT_MAX) begin
        fail("template window took more than 4 cycles");
      end
    end else if (win_mode == 1) begin
      if (load_word < TPL_LOAD_WORDS) begin
        win_req.valid <= 1'b1;
        win_req.we <= 1'b1;
        win_req.addr <= WIN_AW'(4 * ((load_word < TPL_USED_ROWS * 16) ? load_word :
                                     load_word - TPL_USED_ROWS * 16 + TPL_TOP_ROW * 16));
        win_req.wdata <= $urandom;
        if (load_word < CRAFT_ROWS * 16) begin
          win_req.wdata <= {
            craft[4*load_word+3], craft[4*load_word+2], craft[4*load_word+1], craft[4*load_word]
          };
        end
        win_wait <= 1;
        load_word++;
      end
    end else if (win_mode == 2 && (($urandom % 100) < win_pct)) begin
      bit write;
      int unsigned row;
      write = 1'($urandom % 2);
      row = (write || win_scratch_only) ? urange(SCRATCH_ROW, TPL_TOP_ROW - 1) :
          urange(0, TPL_ROW_COUNT - 1);
      win_req.valid <= 1'b1;
      win_req.we <= write;
      win_req.addr <= WIN_AW'(64 * row + 4 * urange(0, 15));
      win_req.wdata <= $urandom;
      win_wait <= 1;
    end
    if (rst_n && win_rsp.ack && !win_req.valid) begin
      fail("template window answer without a request");
    end
  end

  // OUTPUT MONITOR
  frame_exp    cur;
  int unsigned beat_idx;
  bit          in_frame;
  bit          nofit_flag;

  // A long stall fills the frame and header queues and the descriptor queue,
  // as a transmit path waiting for a launch does. Each frame taken after it
  // lets one descriptor in, in the cycle after the one the frame leaves.
  always @(posedge clk) begin
    if (stall_left != 0) begin
      out_ready  <= 1'b0;
      stall_left <= stall_left - 1;
    end else begin
      out_ready <= ($urandom % 100) < ready_pct;
      if (($urandom % 1000) < stall_per_mille) begin
        stall_left <= urange(100, 1500);
      end
    end
    if (rst_n && desc_valid && !desc_ready) begin
      desc_waits++;
    end
    if (rst_n && bld_valid && bld_ready && out_valid && !out_ready) begin
      skid_loads++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      nofit_flag <= 1'b0;
    end else begin
      if (nofit) begin
        if (!(out_valid && out_beat.sop)) begin
          fail("misfit pulse away from a start of frame");
        end
        if (nofit_flag) begin
          fail("second misfit pulse for one frame");
        end
        nofit_flag <= 1'b1;
      end
      if (out_valid && out_ready) begin
        check_beat(nofit || nofit_flag);
        if (out_beat.sop) begin
          nofit_flag <= 1'b0;
        end
      end
    end
  end

  task automatic check_beat(input bit nofit_now);
    int unsigned base;
    int unsigned count;
    if (out_beat.sop) begin
      if (in_frame) begin
        fail("start of frame inside a frame");
      end
      if (exp_q.size() == 0) begin
        fail("frame without a descriptor");
        return;
      end
      cur = exp_q.pop_front();
      beat_idx = 0;
      in_frame = 1'b1;
      if (out_info.desc !== cur.desc) begin
        fail($sformatf(
             "frame descriptor mismatch: stream %0d seq %0d, expected stream %0d seq %0d",
             out_info.desc.stream,
             out_info.desc.seq,
             cur.desc.stream,
             cur.desc.seq
             ));
      end
      if (out_info.fcs_err !== cur.fcs_err) begin
        fail("FCS error flag mismatch");
      end
      if (out_info.l4.kind !== cur.l4.kind || (cur.l4.kind != L4_NONE &&
          (out_info.l4.v6 !== cur.l4.v6 || out_info.l4.l3_pos !== cur.l4.l3_pos ||
           out_info.l4.l4_pos !== cur.l4.l4_pos))) begin
        fail($sformatf(
             "transport notes %0d %0b %0d %0d, expected %0d %0b %0d %0d",
             out_info.l4.kind,
             out_info.l4.v6,
             out_info.l4.l3_pos,
             out_info.l4.l4_pos,
             cur.l4.kind,
             cur.l4.v6,
             cur.l4.l3_pos,
             cur.l4.l4_pos
             ));
      end
      if (cur.l4.kind != L4_NONE) begin
        l4_checked++;
      end
      if (out_info.sig_valid !== cur.sig_valid) begin
        fail($sformatf(
             "signature flag %0d, expected %0d (stream %0d len %0d pos %0d)",
             out_info.sig_valid,
             cur.sig_valid,
             cur.desc.stream,
             cur.desc.len,
             cur.sig_pos
             ));
      end else if (cur.sig_valid) begin
        sig_written++;
        if (cur.sig_pos % 64 > 44) begin
          straddled++;
        end
        if (cur.sig_pos % 64 == 45) begin
          one_byte_tail++;
        end
        if (int'(out_info.sig_pos) != cur.sig_pos) begin
          fail($sformatf("signature position %0d, expected %0d", out_info.sig_pos, cur.sig_pos));
        end
        if (out_info.sig_crc_part !== cur.crc_part) begin
          fail($sformatf(
               "signature CRC part %08x, expected %08x", out_info.sig_crc_part, cur.crc_part));
        end
      end
      // Counted when the frame is taken, because a reset can drop a stalled
      // frame after its pulse.
      if (nofit_now) begin
        nofit_seen++;
      end
      if (nofit_now != cur.nofit) begin
        fail($sformatf("misfit pulse %0d, expected %0d", nofit_now, cur.nofit));
      end
      if (cur.nofit) begin
        nofit_exp++;
      end
    end else if (!in_frame) begin
      fail("beat outside a frame");
      return;
    end

    base  = 64 * beat_idx;
    count = cur.data.size() - base;
    if (count > 64) begin
      count = 64;
    end
    if (int'(out_beat.nbytes) != int'(count)) begin
      fail($sformatf(
           "beat %0d of stream %0d: %0d bytes, expected %0d",
           beat_idx,
           cur.desc.stream,
           out_beat.nbytes,
           count
           ));
    end
    if (out_beat.eop != (base + 64 >= cur.data.size())) begin
      fail($sformatf("end of frame flag wrong in beat %0d of %0d bytes", beat_idx, cur.data.size()
           ));
    end
    for (int index = 0; index < int'(count); index++) begin
      if (out_beat.data[8*index+:8] !== cur.data[base+index]) begin
        fail($sformatf(
             "stream %0d seq %0d len %0d byte %0d: got %02x, expected %02x",
             cur.desc.stream,
             cur.desc.seq,
             cur.desc.len,
             base + index,
             out_beat.data[8*index+:8],
             cur.data[base+index]
             ));
        break;
      end
    end
    // Bytes past the end of the frame leave the builder as zeros.
    for (int index = int'(count); index < 64; index++) begin
      if (out_beat.data[8*index+:8] !== 8'h00) begin
        fail($sformatf(
             "stream %0d len %0d: byte %0d past the end is %02x",
             cur.desc.stream,
             cur.desc.len,
             base + index,
             out_beat.data[8*index+:8]
             ));
        break;
      end
    end
    beat_idx++;
    if (out_beat.eop) begin
      in_frame = 1'b0;
      frames_out++;
    end
  endtask

  // THROUGHPUT PROBE
  int unsigned probe_beats;
  bit          probe_on;

  always @(posedge clk) begin
    if (probe_on && out_valid && out_ready) begin
      probe_beats <= probe_beats + 1;
    end
  end

  // SEQUENCES
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int unsigned idle;
    gen_stop = 1'b1;
    idle = 0;
    while (idle < 400) begin
      @(posedge clk);
      idle = (exp_q.size() == 0 && !desc_valid) ? idle + 1 : 0;
    end
    if (done_seen[0] != accepted[0] || done_seen[1] != accepted[1]) begin
      fail($sformatf(
           "table reads done %0d/%0d, descriptors %0d/%0d",
           done_seen[0],
           done_seen[1],
           accepted[0],
           accepted[1]
           ));
    end
  endtask

  task automatic run_traffic(input string name, input int unsigned frames);
    $display("phase %s: %0d frames, cycle %0d", name, frames, cycle);
    gen_goal = gen_count + frames;
    gen_stop = 1'b0;
    while (gen_count < gen_goal) begin
      @(posedge clk);
    end
    drain();
  endtask

  task automatic run_throughput(input int unsigned kind);
    $display("phase throughput %0d, cycle %0d", kind, cycle);
    len_kind = kind;
    gen_goal = gen_count + 1500;
    gen_stop = 1'b0;
    wait_cycles(100);
    probe_beats = 0;
    probe_on = 1'b1;
    wait_cycles(1000);
    probe_on = 1'b0;
    $display("throughput: %0d beats in 1000 cycles", probe_beats);
    if (probe_beats != 1000) begin
      fail($sformatf("frame kind %0d: %0d beats in 1000 cycles", kind, probe_beats));
    end
    while (gen_count < gen_goal) @(posedge clk);
    drain();
    len_kind = 0;
  endtask

  // Special streams: a template that wraps at the end of the template memory
  // with PAYLOAD 3, a signature that ends one byte into the next beat, one
  // that fills a beat exactly, one that ends at the FCS, and a PRBS stream
  // with a template tail of every size.
  task automatic special_streams();
    for (int bank = 0; bank < 2; bank++) begin
      cfg_tbl[bank][249] = random_cfg();
      cfg_tbl[bank][249].tpl_base = TPL_ROW_COUNT - 2;
      cfg_tbl[bank][249].tpl_len = urange(129, 9300);
      cfg_tbl[bank][249].prbs = 1'b1;
      cfg_tbl[bank][249].payload_high = 1'b1;
      cfg_tbl[bank][250] = random_cfg();
      cfg_tbl[bank][250].sig_en = 1;
      cfg_tbl[bank][250].sig_from_end = 0;
      cfg_tbl[bank][250].sig_offset = 45;
      cfg_tbl[bank][251] = cfg_tbl[bank][250];
      cfg_tbl[bank][251].sig_offset = 44;
      cfg_tbl[bank][252] = cfg_tbl[bank][250];
      cfg_tbl[bank][252].sig_from_end = 1;
      cfg_tbl[bank][252].sig_offset = 0;
      cfg_tbl[bank][253] = cfg_tbl[bank][250];
      cfg_tbl[bank][253].sig_offset = 64 + 45;
      cfg_tbl[bank][254] = cfg_tbl[bank][252];
      cfg_tbl[bank][254].sig_offset = 1;
      cfg_tbl[bank][255] = cfg_tbl[bank][250];
      cfg_tbl[bank][255].prbs = 1;
      cfg_tbl[bank][255].tpl_len = urange(0, 200);
      for (int stream = 246; stream <= 247; stream++) begin
        cfg_tbl[bank][stream] = random_cfg();
        cfg_tbl[bank][stream].ip_en = 1'b1;
        cfg_tbl[bank][stream].ip_v6 = 1'b0;
        cfg_tbl[bank][stream].ip_offset = 14;
        cfg_tbl[bank][stream].tpl_len = 64;
        cfg_tbl[bank][stream].sig_from_end = 1'b1;
        cfg_tbl[bank][stream].sig_offset = 0;
        for (int index = 0; index < MOD_COUNT; index++) begin
          cfg_tbl[bank][stream].mods[index].mode = 0;
        end
      end
      cfg_tbl[bank][246].tpl_base = ONES_ROW;
      cfg_tbl[bank][246].mods[0]  = '{1, 19, 15, 0, 0, 0, 0};
      cfg_tbl[bank][247].tpl_base = ZERO_ROW;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    tbl_ready_pct = 75;
    ready_pct = 100;
    desc_pct = 100;
    win_pct = 0;
    len_kind = 0;
    gen_stop = 1'b1;
    gen_goal = 0;
    gen_count = 0;
    arm_after_reset = 1'b0;
    win_mode = 0;
    load_word = 0;
    stream_lo = 0;
    stream_hi = TX_STREAMS - 1;
    stall_per_mille = 0;
    stall_left = 0;
    desc_waits = 0;
    reset_takes = 0;
    skid_loads = 0;
    win_scratch_only = 1'b1;
    probe_on = 1'b0;
    probe_beats = 0;
    frames_out = 0;
    nofit_seen = 0;
    nofit_exp = 0;
    sig_written = 0;
    straddled = 0;
    one_byte_tail = 0;
    tpl_wraps = 0;
    win_reads = 0;
    win_writes = 0;
    for (int index = 0; index < TPL_BYTES; index++) begin
      tpl_mem[index] = 8'h00;
    end
    for (int index = 0; index < TPL_BYTES / 4; index++) begin
      tpl_known[index] = 1'b0;
    end
    restarts = 0;
    index_wraps = 0;
    started = '0;
    mod_wraps = '{0, 0, 0, 0};
    ip_frames = 0;
    udp_frames = 0;
    udp_late = 0;
    ip6_frames = 0;
    l4_checked = 0;
    ip_validated = 0;
    checksum_zero = 0;
    checksum_ones = 0;
    for (int stream = 0; stream < TX_STREAMS; stream++) begin
      next_index[stream] = 0;
      next_seq[stream]   = $urandom;
      if (stream % 16 == 0) begin
        next_seq[stream] = 32'hFFFF_FFF0;
      end
      cfg_tbl[0][stream] = random_cfg();
      cfg_tbl[1][stream] = random_cfg();
    end
    craft_rows();
    craft6_rows();
    special_streams();

    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    // Template load, then readback while idle
    $display("phase template load, cycle %0d", cycle);
    win_mode = 1;
    while (load_word < TPL_LOAD_WORDS || win_req.valid) @(posedge clk);
    win_scratch_only = 1'b0;
    win_mode = 2;
    win_pct = 50;
    wait_cycles(3000);
    win_scratch_only = 1'b1;

    // Mixed traffic, each table bank not ready one cycle in four
    win_pct = 20;
    run_traffic("mixed", 1500);

    // Backpressure at the output
    ready_pct = 60;
    desc_pct = 70;
    tbl_ready_pct = 60;
    run_traffic("backpressure", 1000);

    // Long output stalls with full queues. A few streams only, so that
    // frames of one stream follow each other through the modifier state.
    ready_pct = 90;
    desc_pct = 100;
    tbl_ready_pct = 75;
    stream_lo = 0;
    stream_hi = 3;
    stall_per_mille = 4;
    desc_waits = 0;
    run_traffic("output stalls, few streams", 600);
    stream_hi = 47;
    run_traffic("output stalls", 600);
    stall_per_mille = 0;
    stream_hi = TX_STREAMS - 1;
    $display("descriptor held off by full queues in %0d cycles", desc_waits);
    if (desc_waits < 1000) begin
      fail("the output stalls did not fill the queues");
    end

    // Special streams
    ready_pct = 80;
    desc_pct = 100;
    tbl_ready_pct = 75;
    stream_lo = 249;
    stream_hi = 255;
    run_traffic("signature corners", 1500);
    stream_lo = 0;
    stream_hi = TX_STREAMS - 1;

    // Checksum corners, both streams at one length
    len_kind  = 3;
    stream_lo = 246;
    stream_hi = 247;
    run_traffic("checksum corners", 400);
    len_kind = 0;
    stream_lo = 0;
    stream_hi = TX_STREAMS - 1;

    // Throughput with one-beat and two-beat frames
    win_mode = 0;
    ready_pct = 100;
    tbl_ready_pct = 100;
    run_throughput(1);
    run_throughput(2);

    // Reset in mid-traffic, then a descriptor and a window access in the
    // first cycle after it
    win_mode = 2;
    ready_pct = 70;
    tbl_ready_pct = 75;
    for (int round = 0; round < 4; round++) begin
      $display("phase reset %0d, cycle %0d", round, cycle);
      gen_goal = gen_count + 100000;
      gen_stop = 1'b0;
      wait_cycles(urange(50, 600));
      gen_stop = 1'b1;
      win_mode = 0;
      arm_after_reset = 1'b1;
      rst_n <= 1'b0;
      wait_cycles(urange(3, 8));
      rst_n <= 1'b1;
      wait_cycles(2);
      arm_after_reset = 1'b0;
      win_mode = 2;
      run_traffic("after reset", 200);
    end

    $display("frames %0d, signatures %0d (straddling %0d, one byte over %0d), misfits %0d/%0d",
             frames_out, sig_written, straddled, one_byte_tail, nofit_seen, nofit_exp);
    $display("window reads %0d, writes %0d, templates across the wrap %0d", win_reads, win_writes,
             tpl_wraps);
    if (nofit_seen != nofit_exp) begin
      fail("misfit count mismatch");
    end
    if (straddled == 0 || one_byte_tail == 0 || nofit_exp == 0 || tpl_wraps == 0) begin
      fail("a signature corner was not reached");
    end
    $display(
        "beats taken by the inserter behind a stalled output %0d, descriptors taken in reset %0d",
        skid_loads, reset_takes);
    if (skid_loads == 0 || reset_takes == 0) begin
      fail("a handshake corner was not reached");
    end
    $display(
        "modifiers: overlapping bits %0d, increment wraps %0d, decrement wraps %0d, restarts %0d",
        mod_wraps[0], mod_wraps[1], mod_wraps[2], restarts);
    $display("frame numbers wrapped through 0 after the first frame: %0d", index_wraps);
    if (mod_wraps[0] == 0 || mod_wraps[1] == 0 || mod_wraps[2] == 0 || restarts == 0 ||
        index_wraps == 0) begin
      fail("a modifier corner was not reached");
    end
    $display(
        "L3: frames %0d (IPv6 %0d), UDP lengths %0d (past byte 63 %0d), IPv4 headers validated %0d, checksums 0x0000 %0d, 0xFFFF %0d, transport notes %0d",
        ip_frames, ip6_frames, udp_frames, udp_late, ip_validated, checksum_zero, checksum_ones,
        l4_checked);
    if (ip_frames == 0 || ip6_frames == 0 || udp_frames == 0 || udp_late == 0 ||
        ip_validated == 0 || checksum_zero == 0 || checksum_ones == 0 || l4_checked == 0) begin
      fail("an L3 corner was not reached");
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $fatal(1, "RESULT: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
