// Transmit scoreboard: every frame against the model in merged key order, and the port rule.
class tb_tx_scoreboard extends tb_frame_sink;
  tb_model model;
  tb_tx_desc expected[$];

  // port rule state, as seen and as the model places the frames
  bit port_first;
  longint unsigned port_end;
  int dic;
  int dic_max;
  bit place_first;
  longint unsigned place_end;
  int place_dic;

  // results
  int unsigned matched;
  int unsigned start_errors;
  int unsigned byte_errors;
  int unsigned crc_errors;
  int unsigned unexpected;
  int unsigned early;
  int unsigned free_launches;
  longint unsigned max_free_error;  // bytes
  longint unsigned idle_bytes;
  longint unsigned float_delta;
  int unsigned csum_checked;  // frames whose transport checksum a receiver validated
  int unsigned csum_errors;
  int unsigned csum_stack_written[16];  // by the stack number of the cover signals
  int unsigned csum_events[string];  // frames of each transport cover event
  bit keep_stamps;
  bit [31:0] stamp_seconds[$];  // of every frame with a signature, with keep_stamps
  virtual tb_if vif;  // cover signals
  bit last_corrected;  // the previous frame had its checksum written
  longint unsigned last_word;  // the word of the previous frame's last byte
  bit check_starts;
  bit check_bytes;

  // pcap and the field list for the dissection check
  bit pcap_on;
  int list_file;
  int unsigned pcap_index;

  `include "tb_sb_sched.svh"

  function new(tb_model model);
    this.model   = model;
    check_starts = 1;
    check_bytes  = 1;
    reset_port();
  endfunction

  // Drops the expected frames of a stopped stream
  function void trim_stream(int stream);
    tb_tx_desc kept[$];
    foreach (expected[i]) if (expected[i].stream != stream) kept.push_back(expected[i]);
    expected = kept;
  endfunction

  function void reset_port();
    port_first = 1;
    last_corrected = 0;
    dic = 0;
    place_first = 1;
    place_dic = 0;
  endfunction

  function void open_pcap(string pcap_path, string list_path);
    pcap_on = tb_pcap_open(pcap_path);
    tb_report::check(pcap_on, $sformatf("cannot open %s", pcap_path));
    list_file = $fopen(list_path, "w");
    tb_report::check(list_file != 0, $sformatf("cannot open %s", list_path));
  endfunction

  function void close_pcap();
    if (pcap_on) tb_pcap_close();
    if (list_file != 0) $fclose(list_file);
    pcap_on   = 0;
    list_file = 0;
  endfunction

  // Port rule of the specification: candidate start after a frame that ended at end_time
  function longint unsigned candidate(bit first, longint unsigned end_time, int dic_now,
                                      output int dic_next);
    longint unsigned p;
    int r;
    dic_next = dic_now;
    if (first) return 0;
    p = end_time + longint'(model.port_ipg < 8 ? 8 : model.port_ipg);
    r = int'(p % 8);
    if (r == 0) return p;
    if (dic_now + r <= 7) begin
      dic_next = dic_now + r;
      return p - r;
    end
    dic_next = (dic_now - (8 - r) < 0) ? 0 : dic_now - (8 - r);
    return p + 8 - r;
  endfunction

  virtual function void put(tb_frame f);
    tb_tx_desc d;
    longint unsigned cand;
    longint unsigned place_cand;
    longint unsigned expected_start;
    int dic_next;
    int place_dic_next;
    bit sig_fit;
    bit port_free;
    tb_bytes_t want;
    tb_csum_result csum;
    int length;
    if (f.aborted) return;
    length = f.data.size();
    sched_drop_stopped(f);
    if (expected.size() == 0) begin
      unexpected++;
      tb_report::error($sformatf(
                       "[tx] unexpected frame of %0d bytes at schedule time %0d", length, f.start));
      return;
    end
    sched_before(f);
    d = expected.pop_front();

    // a start whose first key is the command time plus the lead: every floating key moves alike
    if (d.floating) begin
      longint unsigned delta = (f.start - d.key) & STIME_MASK;
      tb_report::check(
          delta % WORD_BYTES == 0, $sformatf(
          "[tx] first frame after a start at the lead starts at %0d, not at a word", f.start));
      foreach (expected[i]) begin
        if (expected[i].floating) begin
          expected[i].key = (expected[i].key + delta) & STIME_MASK;
          expected[i].floating = 0;
        end
      end
      d.key = f.start;
      d.floating = 0;
      float_delta = delta;
      $display("[tx] start command took effect at schedule time %0d", f.start - START_LEAD_BYTES);
    end

    // Placement by the model alone, so that a late start also shows in every frame a busy port
    // carries behind it. A frame not yet complete in the transmit FIFO may start later only on
    // an overbooked port, which no scored test makes, so no such start is accepted.
    cand = candidate(port_first, port_end, dic, dic_next);
    place_cand = candidate(place_first, place_end, place_dic, place_dic_next);
    if (place_first) expected_start = round_up8(d.key);
    else
      expected_start = stime_before(place_cand, round_up8(d.key)) ? round_up8(d.key) : place_cand;
    port_free = place_first || !stime_before(round_up8(d.key), place_cand);
    if (stime_before(f.start, d.key)) begin
      early++;
      tb_report::error($sformatf(
                       "[tx] stream %0d seq %0d starts at %0d before its key %0d",
                       d.stream,
                       d.seq,
                       f.start,
                       d.key
                       ));
    end
    if (port_free) begin
      longint unsigned launch_error = (f.start - d.key) & STIME_MASK;
      free_launches++;
      if (launch_error > max_free_error) max_free_error = launch_error;
    end
    if (check_starts && f.start != expected_start) begin
      start_errors++;
      tb_report::error($sformatf(
                       "[tx] frame %0d (stream %0d seq %0d key %0d len %0d) starts at %0d, expected %0d",
                       matched,
                       d.stream,
                       d.seq,
                       d.key,
                       d.len,
                       f.start,
                       expected_start
                       ));
    end
    sched_after(f, d, port_free);
    if (!port_first) idle_bytes += (f.start - port_end) & STIME_MASK;
    if (!port_first && f.start != cand) dic_next = 0;
    dic = dic_next;
    if (dic > dic_max) dic_max = dic;
    if (dic < 0 || dic > 7)
      tb_report::error($sformatf("[tx] deficit idle count %0d out of range", dic));
    port_first = 0;
    port_end   = (f.start + 8 + longint'(length)) & STIME_MASK;
    if (!place_first && expected_start != place_cand) place_dic_next = 0;
    place_dic   = place_dic_next;
    place_first = 0;
    place_end   = (expected_start + 8 + longint'(d.len)) & STIME_MASK;

    // resolve a pending time-of-day SET from the first stamp after it
    if (model.tod.pending && f.cycle > model.tod.pending_first && d.cfg.sig_en() &&
        model.signature_fits(
            d.cfg, length
        )) begin
      int pos = model.signature_pos(d.cfg, length);
      if (!model.tod.resolve_set(
              f.cycle,
              f.column,
              {
                f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]
              },
              {
                f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]
              }
          ))
        tb_report::error("[tx] no effect cycle of the ToD SET explains the first stamp");
    end

    // contents
    want = model.build_frame(d, f.start, sig_fit);
    csum = model.csum;
    if (check_bytes) begin
      if (length != d.len) begin
        byte_errors++;
        tb_report::error(
            $sformatf(
            "[tx] stream %0d seq %0d: length %0d, expected %0d", d.stream, d.seq, length, d.len));
      end else begin
        for (int i = 0; i < length; i++) begin
          if (f.data[i] != want[i]) begin
            byte_errors++;
            tb_report::error($sformatf(
                             "[tx] stream %0d seq %0d len %0d: byte %0d is 0x%02x, expected 0x%02x (seen %s, expected %s)",
                             d.stream,
                             d.seq,
                             length,
                             i,
                             f.data[i],
                             want[i],
                             hex_bytes(
                                 f.data, i, 8
                             ),
                             hex_bytes(
                                 want, i, 8
                             )
                             ));
            break;
          end
        end
      end
    end

    if (keep_stamps && d.cfg.sig_en() && sig_fit && length == d.len) begin
      int pos = model.signature_pos(d.cfg, length);
      stamp_seconds.push_back({f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]});
    end

    // CRCs of what was seen, against zlib
    if (length >= 4) begin
      bit [31:0] fcs = crc32_of(f.data, 0, length - 4);
      if (d.cfg.fcs_err()) fcs = ~fcs;
      if (fcs != {f.data[length-1], f.data[length-2], f.data[length-3], f.data[length-4]}) begin
        crc_errors++;
        tb_report::error($sformatf("[tx] stream %0d seq %0d: FCS differs from zlib", d.stream, d.seq
                         ));
      end
    end
    if (d.cfg.sig_en() && sig_fit && length == d.len) begin
      int pos = model.signature_pos(d.cfg, length);
      bit [31:0] crc = crc32_of(f.data, pos, 16);
      if (crc != {f.data[pos+19], f.data[pos+18], f.data[pos+17], f.data[pos+16]}) begin
        crc_errors++;
        tb_report::error(
            $sformatf("[tx] stream %0d seq %0d: signature CRC differs from zlib", d.stream, d.seq));
      end
    end

    // transport checksum of what was seen, by a receiver's rules
    if (csum.receiver_valid && length == d.len) check_transport(f, d, csum);
    if (tb_model::l4_enabled(d.cfg)) cover_transport(f, csum);
    last_corrected = csum.outcome == CSUM_WRITTEN;
    last_word = (f.cycle * WORD_BYTES + longint'(f.column * COLUMN_BYTES + 8 + length - 1)) /
        WORD_BYTES;

    // port counters
    if (tb_model::l4_enabled(d.cfg)) model.csum_used = 1;
    if (csum.outcome inside {CSUM_SKIP_FIELD, CSUM_SKIP_SIGNATURE}) model.csum_skip++;
    model.counter[PC_TX_FRAMES]++;
    model.counter[PC_TX_BYTES] += d.len;
    if (d.cfg.fcs_err()) model.counter[PC_TX_FCS_ERR]++;
    if (d.cfg.sig_en() && !sig_fit) model.counter[PC_TX_SIG_NOFIT]++;
    model.an.tx_frame(d.len, f.cycle);

    if (pcap_on) begin
      bit [31:0] sec;
      bit [31:0] ns;
      model.tod.tx_stamp(f.cycle, f.column, sec, ns);
      pcap_write(f.data, length - 4, sec, ns);
      if (list_file != 0)
        $fdisplay(
            list_file,
            "%0d %0d %0d %0d %0d %s%s",
            pcap_index,
            d.cfg.tpl_base(),
            length - 4,
            (d.cfg.sig_en() && sig_fit) ? model.signature_pos(
                d.cfg, length
            ) : -1,
            d.stream,
            (d.cfg.sig_en() && sig_fit) ? hex_bytes(
                want, model.signature_pos(d.cfg, length), 20
            ) : "-",
            model.header_fields(
                d.cfg, want, csum
            )
        );
      pcap_index++;
    end
    matched++;
  endfunction

  function void cover_transport(tb_frame f, tb_csum_result csum);
    int tags = (csum.o - 14) / 4;
    bit [3:0] stack = (csum.o inside {14, 18, 22}) ? 4'(2 * (3 * csum.ipv6 + tags) + csum.tcp) : 4'hF;
    bit written = csum.outcome == CSUM_WRITTEN;
    bit next_word = (f.column * COLUMN_BYTES + 8 + csum.field) / WORD_BYTES == 1;
    bit udp_ffff = written && !csum.tcp && csum.value == 16'hFFFF;
    bit tcp_zero = written && csum.tcp && csum.value == 16'h0000;
    bit shared_word = written && last_corrected && last_word == f.cycle;
    string causes[6] = '{
        "field_past_end",
        "sig_field",
        "sig_addresses",
        "sig_protocol",
        "sig_l3_length",
        "sig_udp_length"
    };

    // the cover points' events, counted for the tests' own checks
    if (written) csum_stack_written[stack]++;
    if (written && next_word) csum_events[$sformatf("next_word_column_%0d", f.column)]++;
    if (written && csum.odd_signature) csum_events["odd_signature"]++;
    if (udp_ffff) csum_events["udp_ffff"]++;
    if (tcp_zero) csum_events["tcp_zero"]++;
    if (shared_word) csum_events["shared_word"]++;
    foreach (causes[i]) if (csum.cause[i]) csum_events[causes[i]]++;

    if (vif == null) return;
    vif.csum_stack = stack;
    vif.csum_written = written;
    vif.csum_column = 2'(f.column);
    vif.csum_next_word = next_word;
    vif.csum_odd_signature = csum.odd_signature;
    vif.csum_udp_ffff = udp_ffff;
    vif.csum_tcp_zero = tcp_zero;
    vif.csum_cause = csum.cause;
    vif.csum_shared_word = shared_word;
    vif.csum_frames++;
  endfunction

  function void check_transport(tb_frame f, tb_tx_desc d, tb_csum_result csum);
    int sum = transport_sum_of(f.data, f.data.size() - 4, csum.o);
    csum_checked++;
    if (sum == 16'hFFFF) return;
    csum_errors++;
    tb_report::error($sformatf(
                     "[tx] stream %0d seq %0d len %0d: %s checksum 0x%02x%02x does not hold for a receiver (sum %0d)",
                     d.stream,
                     d.seq,
                     f.data.size(),
                     csum.tcp ? "TCP" : "UDP",
                     f.data[csum.field],
                     f.data[csum.field+1],
                     sum
                     ));
  endfunction
endclass
