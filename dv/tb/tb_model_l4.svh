// TRANSPORT CHECKSUM
// Sum of the big-endian words of count bytes from first, an odd last byte padded with zero
static function longint unsigned word_sum(const ref tb_bytes_t data, input int first,
                                          input int count);
  longint unsigned sum = 0;
  for (int i = 0; i + 1 < count; i += 2) sum += 64'({data[first+i], data[first+i+1]});
  if (count % 2 != 0) sum += 64'({data[first+count-1], 8'h00});
  return sum;
endfunction

static function bit [15:0] fold16(longint unsigned sum);
  while (sum >> 16 != 0) sum = (sum & 64'hFFFF) + (sum >> 16);
  return 16'(sum);
endfunction

// Checksum of the segment from byte u to L-5 and its pseudo-header, the field at byte field
// taken as zero. UDP sends a computed 0x0000 as 0xFFFF.
static function bit [15:0] transport_checksum(const ref tb_bytes_t data, input bit ipv6,
                                              input int o, input int u, input int protocol,
                                              input int field);
  int segment_length = data.size() - 4 - u;
  longint unsigned sum;
  bit [15:0] value;
  sum = ipv6 ? word_sum(data, o + 8, 32) : word_sum(data, o + 12, 8);
  sum += 64'(protocol) + 64'(segment_length);
  sum += word_sum(data, u, segment_length);
  sum -= 64'({data[field], data[field+1]});
  value = ~fold16(sum);
  if (protocol == 17 && value == 16'h0000) value = 16'hFFFF;
  return value;
endfunction

static function bit covers(int sig_pos, int first, int last);
  return sig_pos <= last && sig_pos + SIGNATURE_BYTES - 1 >= first;
endfunction

// Step 6 on a frame holding everything but its FCS. sig_pos is -1 without a signature.
static function tb_csum_result transport_correct(tb_stream_cfg c, tb_l3_layout layout,
                                                 ref tb_bytes_t data, input int sig_pos);
  tb_csum_result result;
  int length = data.size();
  int o = layout.o;
  int u = layout.u;
  result.outcome = CSUM_NONE;
  result.ipv6 = layout.ipv6;
  result.o = o;
  result.tcp = layout.protocol == 8'd6;
  result.u = u;
  result.field = u + (result.tcp ? 16 : 6);
  if (!l4_enabled(c) || !layout.acting || !(layout.protocol inside {8'd6, 8'd17})) return result;
  if (result.field + 1 > length - 5) begin
    result.outcome = CSUM_SKIP_FIELD;
    result.cause[CAUSE_FIELD_PAST_END] = 1;
    return result;
  end

  // fields the sum depends on, under a written signature
  if (sig_pos >= 0) begin
    result.cause[CAUSE_SIG_FIELD] = covers(sig_pos, result.field, result.field + 1);
    if (layout.ipv6) begin
      result.cause[CAUSE_SIG_ADDRESSES] = covers(sig_pos, o + 8, o + 39);
      result.cause[CAUSE_SIG_PROTOCOL] = covers(sig_pos, o + 6, o + 6);
      result.cause[CAUSE_SIG_L3_LENGTH] = covers(sig_pos, o + 4, o + 5);
    end else begin
      result.cause[CAUSE_SIG_ADDRESSES] = covers(sig_pos, o + 12, o + 19);
      result.cause[CAUSE_SIG_PROTOCOL] = covers(sig_pos, o + 9, o + 9);
      result.cause[CAUSE_SIG_L3_LENGTH] = covers(sig_pos, o + 2, o + 3);
    end
    if (!result.tcp) result.cause[CAUSE_SIG_UDP_LENGTH] = covers(sig_pos, u + 4, u + 5);
  end
  if (result.cause != 0) begin
    result.outcome = CSUM_SKIP_SIGNATURE;
    return result;
  end

  result.outcome = CSUM_WRITTEN;
  result.value = transport_checksum(data, layout.ipv6, o, u, layout.protocol, result.field);
  result.from_zero = !result.tcp && result.value == 16'hFFFF;
  result.odd_signature = sig_pos >= 0 && sig_pos + SIGNATURE_BYTES > u && (sig_pos - u) % 2 != 0;
  data[result.field] = result.value[15:8];
  data[result.field+1] = result.value[7:0];

  // a receiver finds the segment from the version, IHL and protocol as sent
  if (layout.ipv6) result.receiver_valid = data[o][7:4] == 4'd6 && data[o+6] == layout.protocol;
  else
    result.receiver_valid = data[o][7:4] == 4'd4 && int'(data[o][3:0]) * 4 == layout.h &&
        data[o+9] == layout.protocol;
  return result;
endfunction
