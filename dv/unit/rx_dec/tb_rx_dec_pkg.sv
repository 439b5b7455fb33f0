// Stimulus, reference model and checks for the receive decoder testbench.
package tb_rx_dec_pkg;
  import vt_pkg::*;

  import "DPI-C" function int unsigned rx_dec_crc32_byte(
    input int unsigned  crc,
    input byte unsigned data
  );

  localparam int LEN_LIMIT = 16383;
  localparam int GAP_SAT = 65535;
  localparam int PRE_BYTES = 7;  // preamble and SFD after the start
  localparam int JUDGE_LAG = 4;  // end word to the settings that judge the frame
  localparam int WORD_LAG = 4;  // port word to the capture word view

  typedef struct {
    logic [MII_DW-1:0] data;
    logic [MII_CW-1:0] ctrl;
    bit                rst;
    an_cfg_t           cfg;
  } word_t;

  typedef struct {
    rx_rec_t rec;
    int start_pos;
    int end_word;
  } expect_t;

  // Capture word view of one port word
  typedef struct {
    rx_word_t word;
    int       cycle;
  } word_expect_t;

  // Receive stamp the testbench drives for column col of word cycle.
  function automatic rx_ts_t col_stamp(input int cycle, input int col);
    rx_ts_t stamp;
    stamp.sec  = 32'(cycle >> 10) + 32'd1000;
    stamp.ns   = (32'(cycle & 1023) * 32'd4 + 32'(col)) ^ 32'h3A00_0000;
    stamp.frac = 8'(cycle * 5 + col * 64);
    return stamp;
  endfunction

  function automatic int unsigned zlib_crc(ref byte unsigned bytes[$], input int first,
                                           input int count);
    int unsigned crc;
    crc = 0;
    for (int index = first; index < first + count; index++) begin
      crc = rx_dec_crc32_byte(crc, bytes[index]);
    end
    return crc;
  endfunction

  // FRAME CONTENTS
  typedef struct {
    int          len;
    bit          with_sig;
    int          sig_offset;
    bit          bad_fcs;
    bit          bad_sig_crc;
    bit          bad_magic;
    int unsigned stream;
    int unsigned seq;
    int unsigned tx_sec;
    int unsigned tx_ns;
  } frame_opt_t;

  function automatic frame_opt_t frame_opt(input int len, input int sig_offset);
    frame_opt_t opt;
    opt.len         = len;
    opt.with_sig    = 1'b1;
    opt.sig_offset  = sig_offset;
    opt.bad_fcs     = 1'b0;
    opt.bad_sig_crc = 1'b0;
    opt.bad_magic   = 1'b0;
    opt.stream      = $urandom & 32'hFFFF;
    opt.seq         = $urandom;
    opt.tx_sec      = $urandom;
    opt.tx_ns       = $urandom % 1_000_000_000;
    return opt;
  endfunction

  function automatic void build_frame(ref byte unsigned bytes[$], input frame_opt_t opt);
    int          pos;
    int unsigned crc;
    bytes.delete();
    for (int index = 0; index < opt.len; index++) begin
      bytes.push_back(8'($urandom));
    end
    pos = opt.len - SIG_BYTES - FCS_BYTES - opt.sig_offset;
    if (opt.with_sig && pos >= 0) begin
      for (int index = 0; index < 4; index++) begin
        bytes[pos+index] = opt.tx_sec[31-8*index-:8];
        bytes[pos+4+index] = opt.tx_ns[31-8*index-:8];
        bytes[pos+10+index] = opt.seq[31-8*index-:8];
      end
      bytes[pos+8] = opt.stream[15:8];
      bytes[pos+9] = opt.stream[7:0];
      bytes[pos+14] = opt.bad_magic ? 8'h57 : 8'h56;
      bytes[pos+15] = 8'h54;
      crc = zlib_crc(bytes, pos, 16);
      if (opt.bad_sig_crc) begin
        crc ^= 32'h1 << ($urandom % 32);
      end
      for (int index = 0; index < 4; index++) begin
        bytes[pos+16+index] = crc[8*index+:8];
      end
    end
    if (opt.len >= FCS_BYTES) begin
      crc = zlib_crc(bytes, 0, opt.len - FCS_BYTES);
      if (opt.bad_fcs) begin
        crc = ~crc;
      end
      for (int index = 0; index < 4; index++) begin
        bytes[opt.len-FCS_BYTES+index] = crc[8*index+:8];
      end
    end
  endfunction

  // A frame too short for its offset, whose window reaches back into the
  // preamble and there holds a correct signature. It must not count as one.
  function automatic void build_phantom(ref byte unsigned bytes[$], input int len,
                                        input int sig_offset);
    byte unsigned sig [$];
    int           pos;
    int unsigned  crc;
    bytes.delete();
    for (int index = 0; index < len; index++) begin
      bytes.push_back(8'($urandom));
    end
    pos = len - SIG_BYTES - FCS_BYTES - sig_offset;
    for (int index = 0; index < SIG_BYTES; index++) begin
      if (pos + index == -1) sig.push_back(SFD_BYTE);
      else if (pos + index < 0) sig.push_back(PREAMBLE_BYTE);
      else sig.push_back(bytes[pos+index]);
    end
    sig[14] = 8'h56;
    sig[15] = 8'h54;
    crc = zlib_crc(sig, 0, 16);
    for (int index = 0; index < 4; index++) begin
      sig[16+index] = crc[8*index+:8];
    end
    for (int index = 0; index < SIG_BYTES; index++) begin
      if (pos + index >= 0) bytes[pos+index] = sig[index];
    end
    crc = zlib_crc(bytes, 0, len - FCS_BYTES);
    for (int index = 0; index < 4; index++) begin
      bytes[len-FCS_BYTES+index] = crc[8*index+:8];
    end
  endfunction

  // WIRE BUILDER
  class rx_gen;
    bit      [8:0] bytes   [$];  // control flag and byte, first on the wire first
    word_t         words   [$];
    an_cfg_t       cfg;
    int            flushed;

    function new();
      flushed = 0;
      cfg = '0;
      cfg.max_len = 14'(FRAME_MAX);
    endfunction

    function int pos();
      return flushed + int'(bytes.size());
    endfunction

    function void put_ctrl(input byte unsigned code);
      bytes.push_back({1'b1, code});
    endfunction

    function void put_data(input byte unsigned value);
      bytes.push_back({1'b0, value});
    endfunction

    function void idle(input int count);
      repeat (count) put_ctrl(CC_IDLE);
    endfunction

    function void to_column();
      while (pos() % COL_BYTES != 0) idle(1);
    endfunction

    function void to_word();
      while (pos() % WORD_BYTES != 0) idle(1);
    endfunction

    function void start();
      if (pos() % COL_BYTES != 0) $fatal(1, "stimulus: start off a column");
      put_ctrl(CC_START);
      repeat (6) put_data(PREAMBLE_BYTE);
      put_data(SFD_BYTE);
    endfunction

    function void put_frame(ref byte unsigned frame[$]);
      foreach (frame[index]) put_data(frame[index]);
    endfunction

    // Full words go out with the current settings.
    function void flush(input bit rst = 1'b0);
      word_t word;
      while (bytes.size() >= WORD_BYTES) begin
        word.rst = rst;
        word.cfg = cfg;
        for (int index = 0; index < WORD_BYTES; index++) begin
          {word.ctrl[index], word.data[8*index+:8]} = bytes.pop_front();
        end
        words.push_back(word);
        flushed += WORD_BYTES;
      end
    endfunction
  endclass

  // REFERENCE MODEL
  // Byte by byte, as the delineation rules read.
  typedef enum {
    HUNT,
    PREAMBLE,
    DATA
  } model_state_e;

  class rx_model;
    model_state_e state;
    int           pre_left;
    byte unsigned frame                                [    $];
    int           last_end;  // -1 before the first end
    int           start_pos;
    rx_ts_t       stamp;
    int           gap;
    an_cfg_t      cfg;
    int           cycle;
    int           ends_in_word;
    int           max_ends_in_word;
    expect_t      stat_q                               [    $];
    expect_t      rec_q                                [    $];
    word_expect_t word_q                               [    $];
    rx_word_t     view;
    int           word_base;
    // tallies
    int           n_frames;
    int           n_code;
    int           n_fcs;
    int           n_runt;
    int           n_oversize;
    int           n_sig_ok;
    int           n_limit;
    int           n_start_col                          [COL_N];
    int           n_sig_split_one;
    int           n_sig_offset_ok                      [   64];
    int           n_two_ends;
    int           n_gap_one;

    function new();
      reset();
      n_frames = 0;
      n_code = 0;
      n_fcs = 0;
      n_runt = 0;
      n_oversize = 0;
      n_sig_ok = 0;
      n_limit = 0;
      n_sig_split_one = 0;
      n_two_ends = 0;
      n_gap_one = 0;
      max_ends_in_word = 0;
      foreach (n_start_col[col]) n_start_col[col] = 0;
      foreach (n_sig_offset_ok[offset]) n_sig_offset_ok[offset] = 0;
    endfunction

    function void reset();
      state = HUNT;
      last_end = -1;
      frame.delete();
    endfunction

    function void begin_frame(input int position);
      int col;
      col = int'((position % WORD_BYTES) / COL_BYTES);
      state = PREAMBLE;
      pre_left = PRE_BYTES;
      frame.delete();
      start_pos = position;
      stamp = col_stamp(cycle, col);
      if (last_end < 0 || position - last_end > GAP_SAT) begin
        gap = GAP_SAT;
      end else begin
        gap = int'(position - last_end);
      end
      if (gap == 1) n_gap_one++;
      n_start_col[col]++;
    endfunction

    function void end_frame(input bit code, input int position);
      expect_t     item;
      rx_rec_t     rec;
      int          len;
      int          sig_pos;
      int unsigned crc;
      int unsigned fcs;
      bit          magic;
      len = frame.size();
      rec = '0;
      rec.len = LEN_W'(len);
      rec.gap = 16'(gap);
      rec.rx_ts = stamp;
      rec.code_err = code;
      rec.runt = len < FRAME_MIN;
      rec.oversize = len > int'(cfg.max_len);
      if (!code) begin
        if (len < FCS_BYTES) begin
          rec.fcs_err = 1'b1;
        end else begin
          crc = zlib_crc(frame, 0, len - FCS_BYTES);
          for (int index = 0; index < 4; index++) begin
            fcs[8*index+:8] = frame[len-FCS_BYTES+index];
          end
          rec.fcs_err = (crc != fcs);
        end
      end
      sig_pos = len - SIG_BYTES - FCS_BYTES - int'(cfg.sig_offset);
      if (!rec.code_err && !rec.fcs_err && !rec.runt && sig_pos >= 0) begin
        magic = (frame[sig_pos+14] == 8'h56) && (frame[sig_pos+15] == 8'h54);
        crc   = zlib_crc(frame, sig_pos, 16);
        for (int index = 0; index < 4; index++) begin
          fcs[8*index+:8] = frame[sig_pos+16+index];
        end
        if (magic && crc == fcs) begin
          rec.sig_ok = 1'b1;
          rec.tx_ts.sec = {frame[sig_pos], frame[sig_pos+1], frame[sig_pos+2], frame[sig_pos+3]};
          rec.tx_ts.ns = {frame[sig_pos+4], frame[sig_pos+5], frame[sig_pos+6], frame[sig_pos+7]};
          rec.stream = {frame[sig_pos+8], frame[sig_pos+9]};
          rec.seq = {frame[sig_pos+10], frame[sig_pos+11], frame[sig_pos+12], frame[sig_pos+13]};
          n_sig_ok++;
          n_sig_offset_ok[cfg.sig_offset]++;
          // last signature byte alone in its word
          if ((start_pos + COL_BYTES + sig_pos + SIG_BYTES - 1) % WORD_BYTES == 0) begin
            n_sig_split_one++;
          end
        end
      end
      item.rec = rec;
      item.start_pos = start_pos;
      item.end_word = cycle;
      stat_q.push_back(item);
      if (len >= FRAME_MIN) rec_q.push_back(item);
      n_frames++;
      if (rec.code_err) n_code++;
      if (rec.fcs_err) n_fcs++;
      if (rec.runt) n_runt++;
      if (rec.oversize) n_oversize++;
      if (len == LEN_LIMIT) n_limit++;
      if (ends_in_word < STAT_LANES) begin
        view.end_valid[ends_in_word] = 1'b1;
        view.end_pos[ends_in_word]   = WORD_POS_W'(position - word_base);
        if (state == PREAMBLE) begin
          view.end_start[ends_in_word] = view.end_pos[ends_in_word];
        end else if (start_pos + COL_BYTES > word_base) begin
          view.end_start[ends_in_word] = WORD_POS_W'(start_pos + COL_BYTES - word_base);
        end else begin
          view.end_start[ends_in_word] = '0;
          view.end_base = LEN_W'(word_base - start_pos - COL_BYTES);
        end
      end
      last_end = position;
      state = HUNT;
      frame.delete();
      ends_in_word++;
    endfunction

    function void put_byte(input bit ctrl, input byte unsigned value, input int position);
      bit at_column;
      at_column = (position % COL_BYTES) == 0;
      if (state == DATA && frame.size() == LEN_LIMIT) begin
        end_frame(1'b1, position);
      end
      case (state)
        HUNT: begin
          if (ctrl && value == CC_START && at_column) begin
            begin_frame(position);
          end
        end
        PREAMBLE: begin
          if (ctrl) begin
            end_frame(1'b1, position);
          end else begin
            pre_left--;
            if (pre_left == 0) state = DATA;
          end
        end
        default: begin
          if (ctrl) begin
            end_frame(value != CC_TERM, position);
            if (value == CC_START && at_column) begin
              begin_frame(position);
            end
          end else begin
            frame.push_back(value);
          end
        end
      endcase
    endfunction

    // One word at the receive port in cycle word_cycle. A frame that ends in
    // it is judged by judge_cfg, the settings in force JUDGE_LAG cycles later.
    function void put_word(input word_t word, input int word_cycle, input an_cfg_t judge_cfg);
      cycle = word_cycle;
      cfg   = judge_cfg;
      if (word.rst) begin
        // Words still in the decoder when the reset starts give no view.
        while (word_q.size() != 0 && word_q[$].cycle + WORD_LAG > word_cycle) begin
          void'(word_q.pop_back());
        end
        reset();
        return;
      end
      ends_in_word = 0;
      word_base = word_cycle * WORD_BYTES;
      view = '0;
      view.valid = 1'b1;
      view.data = word.data;
      for (int index = 0; index < WORD_BYTES; index++) begin
        put_byte(word.ctrl[index], word.data[8*index+:8], word_cycle * WORD_BYTES + index);
      end
      // A preamble never crosses a word, so a frame still open is in its data.
      if (state == DATA) begin
        view.open = 1'b1;
        view.open_len = LEN_W'(frame.size());
      end
      word_q.push_back('{word: view, cycle: word_cycle});
      if (ends_in_word > max_ends_in_word) max_ends_in_word = ends_in_word;
      if (ends_in_word == 2) n_two_ends++;
    endfunction
  endclass

  function automatic bit same_rec(input rx_rec_t expect_rec, input rx_rec_t seen);
    if (expect_rec.len != seen.len || expect_rec.gap != seen.gap || expect_rec.rx_ts != seen.rx_ts ||
        expect_rec.fcs_err != seen.fcs_err || expect_rec.runt != seen.runt ||
        expect_rec.oversize != seen.oversize || expect_rec.code_err != seen.code_err ||
        expect_rec.sig_ok != seen.sig_ok) begin
      return 1'b0;
    end
    if (expect_rec.sig_ok && (expect_rec.stream != seen.stream || expect_rec.seq != seen.seq ||
                              expect_rec.tx_ts != seen.tx_ts)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string rec_text(input rx_rec_t rec);
    return $sformatf(
        "len %0d gap %0d ts %0h.%0h.%0h fcs %0b runt %0b over %0b code %0b sig %0b stream %0h seq %0h tx %0h.%0h",
        rec.len,
        rec.gap,
        rec.rx_ts.sec,
        rec.rx_ts.ns,
        rec.rx_ts.frac,
        rec.fcs_err,
        rec.runt,
        rec.oversize,
        rec.code_err,
        rec.sig_ok,
        rec.stream,
        rec.seq,
        rec.tx_ts.sec,
        rec.tx_ts.ns
    );
  endfunction

endpackage
