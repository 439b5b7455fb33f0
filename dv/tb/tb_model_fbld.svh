// HEADER MODIFIERS
// Last frame whose modifier states were computed, per stream, so a planned stream steps forward
tb_stream_cfg mod_cache_cfg[NUM_TX_STREAMS];
int unsigned mod_cache_index[NUM_TX_STREAMS];
bit [31:0] mod_cache_state[NUM_TX_STREAMS][NUM_MODIFIERS];

static function int mod_mode(tb_stream_cfg c, int m);
  return int'(c.word[W_MOD_CTRL+m][1:0]);
endfunction

static function int mod_last(tb_stream_cfg c, int m);
  return int'(c.word[W_MOD_CTRL+m][13:8]);
endfunction

static function int mod_width(tb_stream_cfg c, int m);
  return int'(c.word[W_MOD_CTRL+m][20:16]) + 1;
endfunction

static function longint unsigned mod_field_mask(tb_stream_cfg c, int m);
  return (64'd1 << mod_width(c, m)) - 1;
endfunction

static function bit [31:0] lfsr_steps(bit [31:0] r, int steps);
  if (r == 0) r = '1;
  for (int i = 0; i < steps; i++) r = {r[30:0], r[31] ^ r[21] ^ r[1] ^ r[0]};
  return r;
endfunction

static function bit [31:0] mod_first(tb_stream_cfg c, int m);
  bit [31:0] start = c.ext[X_MOD_START+4*m];
  if (mod_mode(c, m) == MOD_RANDOM) return (start == 0) ? '1 : start;
  return 32'(start & mod_field_mask(c, m));
endfunction

static function bit [31:0] mod_next(tb_stream_cfg c, int m, bit [31:0] previous);
  longint unsigned mask = mod_field_mask(c, m);
  longint unsigned s = c.ext[X_MOD_START+4*m] & mask;
  longint unsigned e = c.ext[X_MOD_END+4*m] & mask;
  longint unsigned d = c.ext[X_MOD_STEP+4*m] & mask;
  longint unsigned v = previous & mask;
  case (mod_mode(
      c, m
  ))
    MOD_INCREMENT: return 32'((v + d > e) ? s : v + d);
    MOD_DECREMENT: return 32'((v < e + d) ? s : v - d);
    MOD_RANDOM: return lfsr_steps(previous, 32);
    default: return previous;
  endcase
endfunction

// States r_k of frame k of one configuration
function void mod_states(int stream, tb_stream_cfg c, int unsigned index,
                         output bit [31:0] state[NUM_MODIFIERS]);
  int unsigned k;
  if (mod_cache_cfg[stream] == c && mod_cache_index[stream] <= index) begin
    k = mod_cache_index[stream];
    state = mod_cache_state[stream];
  end else begin
    k = 0;
    for (int m = 0; m < NUM_MODIFIERS; m++) state[m] = mod_first(c, m);
  end
  for (; k < index; k++)
  for (int m = 0; m < NUM_MODIFIERS; m++) state[m] = mod_next(c, m, state[m]);
  mod_cache_cfg[stream]   = c;
  mod_cache_index[stream] = index;
  mod_cache_state[stream] = state;
endfunction

// One field: bit i of the value into bit i mod 8 of byte LAST - i/8
static function void put_field(ref tb_bytes_t data, input int length, input int last,
                               input int width, input bit [31:0] value,
                               input bit [31:0] write_mask);
  for (int i = 0; i < width; i++) begin
    int position = last - i / 8;
    if (position < 0 || position >= length - 4 || !write_mask[i]) continue;
    data[position][i%8] = value[i];
  end
endfunction

// L3 CORRECTION
static function bit ip_enabled(tb_stream_cfg c);
  return c.word[W_IP_CTRL][0] && ip_offset(c) <= 44;
endfunction

static function int ip_offset(tb_stream_cfg c);
  return int'(c.word[W_IP_CTRL][13:8]) & ~1;
endfunction

static function bit ip_v6(tb_stream_cfg c);
  return c.word[W_IP_CTRL][1];
endfunction

static function bit l4_enabled(tb_stream_cfg c);
  return c.word[W_IP_CTRL][2];
endfunction

// Network and transport header positions, read from the frame before the modifiers
static function tb_l3_layout l3_layout(tb_stream_cfg c, const ref tb_bytes_t data);
  tb_l3_layout layout;
  layout.acting = ip_enabled(c);
  layout.ipv6 = ip_v6(c);
  layout.o = ip_offset(c);
  if (!layout.acting) return layout;
  if (layout.ipv6) begin
    layout.h = 40;
    layout.protocol = data[layout.o+6];
  end else begin
    layout.h = 4 * ((data[layout.o][3:0] < 5) ? 5 : int'(data[layout.o][3:0]));
    layout.protocol = data[layout.o+9];
  end
  layout.u = layout.o + layout.h;
  return layout;
endfunction

static function bit [15:0] word16(const ref tb_bytes_t data, input int position);
  return {data[position], data[position+1]};
endfunction

static function void put16(ref tb_bytes_t data, input int length, input int position,
                           input bit [15:0] value);
  if (position < length - 4) data[position] = value[15:8];
  if (position + 1 < length - 4) data[position+1] = value[7:0];
endfunction

// Equation 3 of the incremental update, summed as an integer and folded once
static function bit [15:0] checksum_update(bit [15:0] template_checksum, bit [15:0] old_words[$],
                                           bit [15:0] new_words[$]);
  bit [15:0] inverted = ~template_checksum;
  longint unsigned t = 64'(inverted);
  foreach (old_words[i]) begin
    inverted = ~old_words[i];
    t += 64'(inverted) + 64'(new_words[i]);
  end
  if (t == 0) return 16'hFFFF;
  t = t % 64'hFFFF;
  if (t == 0) t = 64'hFFFF;
  return ~16'(t);
endfunction

// Steps 3 and 4 of the frame contents, on a frame holding template and payload
function void build_header(tb_tx_desc d, ref tb_bytes_t data);
  tb_stream_cfg c = d.cfg;
  int length = data.size();
  bit [31:0] state[NUM_MODIFIERS];
  byte unsigned original[64];
  tb_l3_layout layout;
  int o;
  int h;
  bit any_mod = 0;
  for (int m = 0; m < NUM_MODIFIERS; m++) if (mod_mode(c, m) != MOD_OFF) any_mod = 1;
  if (!any_mod && !ip_enabled(c)) return;
  for (int i = 0; i < 64; i++) original[i] = data[i];
  layout = l3_layout(c, data);

  if (d.mod_given) state = d.mod_state;
  else mod_states(d.stream, c, d.index, state);
  for (int m = 0; m < NUM_MODIFIERS; m++) begin
    case (mod_mode(
        c, m
    ))
      MOD_INCREMENT, MOD_DECREMENT:
      put_field(data, length, mod_last(c, m), mod_width(c, m), state[m], '1);
      MOD_RANDOM:
      put_field(data, length, mod_last(c, m), mod_width(c, m), state[m], c.word[W_MOD_MASK+m]);
      default: ;
    endcase
  end

  if (!layout.acting) return;
  o = layout.o;
  h = layout.h;
  if (layout.ipv6) put16(data, length, o + 4, 16'(length - 44 - o));
  else put16(data, length, o + 2, 16'(length - 4 - o));
  if (layout.protocol == 8'd17) put16(data, length, layout.u + 4, 16'(length - 4 - layout.u));
  if (layout.ipv6) return;
  begin
    bit [15:0] old_words[$];
    bit [15:0] new_words[$];
    for (int i = 0; i < h / 2; i++) begin
      int position = o + 2 * i;
      bit [15:0] old_word;
      bit [15:0] new_word;
      if (i == 5 || position + 1 > 63 || position + 1 > length - 5) continue;
      old_word = {original[position], original[position+1]};
      new_word = word16(data, position);
      if (old_word == new_word) continue;
      old_words.push_back(old_word);
      new_words.push_back(new_word);
    end
    put16(data, length, o + 10, checksum_update(
          {original[o+10], original[o+11]}, old_words, new_words));
  end
endfunction

// Header fields of a built frame for the dissection check, empty for a plain template. A
// transport checksum that must hold is marked with its protocol.
function string header_fields(tb_stream_cfg c, const ref tb_bytes_t data,
                              input tb_csum_result result);
  int position = 12;
  bit [15:0] ether_type;
  bit any_mod = 0;
  string text;
  byte unsigned protocol;
  int u;
  for (int m = 0; m < NUM_MODIFIERS; m++) if (mod_mode(c, m) != MOD_OFF) any_mod = 1;
  if (!any_mod && !ip_enabled(c)) return "";
  text = $sformatf(" ipv4=%0d eth.dst=%s eth.src=%s", ip_enabled(c) && !ip_v6(c), mac_text(data, 0),
                   mac_text(data, 6));
  if (ip_enabled(c) && ip_v6(c)) text = {text, " ipv6=1"};
  if (result.receiver_valid) text = {text, result.tcp ? " l4sum=tcp" : " l4sum=udp"};
  ether_type = word16(data, position);
  while ((ether_type == 16'h8100 || ether_type == 16'h88A8) && position < 40) begin
    position += 4;
    ether_type = word16(data, position);
  end
  position += 2;
  // addresses that lie before the FCS
  if (ether_type == 16'h0800 && position + 20 <= data.size() - 4) begin
    text = {
      text,
      $sformatf(
          " ip.src=%0d.%0d.%0d.%0d ip.dst=%0d.%0d.%0d.%0d",
          data[position+12],
          data[position+13],
          data[position+14],
          data[position+15],
          data[position+16],
          data[position+17],
          data[position+18],
          data[position+19]
      )
    };
    protocol = data[position+9];
    u = position + 4 * int'(data[position][3:0]);
  end else if (ether_type == 16'h86DD && position + 40 <= data.size() - 4) begin
    text = {
      text,
      " ipv6.src=",
      hex_bytes(data, position + 8, 16),
      " ipv6.dst=",
      hex_bytes(data, position + 24, 16)
    };
    protocol = data[position+6];
    u = position + 40;
  end else return text;
  // ports that lie before the FCS
  if (u + 4 > data.size() - 4) return text;
  if (protocol == 8'd17)
    text = {
      text, $sformatf(" udp.srcport=%0d udp.dstport=%0d", word16(data, u), word16(data, u + 2))
    };
  if (protocol == 8'd6)
    text = {
      text, $sformatf(" tcp.srcport=%0d tcp.dstport=%0d", word16(data, u), word16(data, u + 2))
    };
  return text;
endfunction

static function string mac_text(const ref tb_bytes_t data, input int first);
  return $sformatf(
      "%02x:%02x:%02x:%02x:%02x:%02x",
      data[first],
      data[first+1],
      data[first+2],
      data[first+3],
      data[first+4],
      data[first+5]
  );
endfunction
