// Unit testbench of the receive MII decoder.
module tb_rx_dec;
  import vt_pkg::*;
  import tb_rx_dec_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 64;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int ISOLATE = 40;  // idle bytes around a malformed frame
  localparam int OFFSET_SET[12] = '{0, 1, 7, 8, 15, 16, 24, 31, 32, 40, 55, 63};

  // DUT
  logic                  clk;
  logic                  rst_n;
  logic     [MII_DW-1:0] mii_data;
  logic     [MII_CW-1:0] mii_ctrl;
  rx_ts_t                col_ts     [     COL_N];
  an_cfg_t               cfg;
  logic                  stat_valid [STAT_LANES];
  rx_rec_t               stat_rec   [STAT_LANES];
  logic                  rec_valid;
  rx_rec_t               rec;
  rx_word_t              word_view;
  int                    seen_words;

  vt_rx_dec u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_mii_data  (mii_data),
      .i_mii_ctrl  (mii_ctrl),
      .i_col_ts    (col_ts),
      .i_cfg       (cfg),
      .o_stat_valid(stat_valid),
      .o_stat_rec  (stat_rec),
      .o_rec_valid (rec_valid),
      .o_rec       (rec),
      .o_word      (word_view)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  rx_gen   gen;
  rx_model model;
  int      errors;
  int      seen_stat;
  int      seen_rec;
  int      delay_min;  // cycles from the end word at the port to its record
  int      delay_max;

  // STIMULUS HELPERS
  function automatic int pick_len();
    int roll;
    roll = $urandom % 100;
    if (roll < 30) return 64 + $urandom % 64;
    if (roll < 50) return 128 + $urandom % 1391;
    if (roll < 54) return 1519 + $urandom % 7698;
    if (roll < 74) return $urandom % 64;
    return 60 + $urandom % 12;
  endfunction

  function automatic int pick_idle();
    int roll;
    roll = $urandom % 100;
    if (roll < 55) return 0;
    if (roll < 80) return 1 + $urandom % 12;
    if (roll < 97) return 13 + $urandom % 200;
    return 2000 + $urandom % 70000;
  endfunction

  function automatic void send(input frame_opt_t opt, input int extra_idle);
    byte unsigned frame[$];
    build_frame(frame, opt);
    gen.to_column();
    gen.start();
    gen.put_frame(frame);
    gen.put_ctrl(CC_TERM);
    gen.idle(extra_idle);
  endfunction

  function automatic frame_opt_t random_opt(input int len);
    frame_opt_t opt;
    int         roll;
    opt = frame_opt(len, int'(gen.cfg.sig_offset));
    roll = $urandom % 100;
    opt.with_sig = roll >= 8;
    opt.bad_fcs = roll inside {[8 : 12]};
    opt.bad_sig_crc = roll inside {[13 : 16]};
    opt.bad_magic = roll inside {[17 : 19]};
    if (($urandom % 8) == 0) opt.sig_offset = $urandom % 64;
    return opt;
  endfunction

  // Settings change only on an idle wire, well clear of any frame end.
  function automatic void settle();
    gen.idle(8 * WORD_BYTES);
    gen.to_word();
    gen.flush();
  endfunction

  function automatic void put_random_data(input int count);
    repeat (count) gen.put_data(8'($urandom));
  endfunction

  // TRAFFIC
  function automatic void phase_traffic(input int frames);
    for (int index = 0; index < frames; index++) begin
      send(random_opt(pick_len()), pick_idle());
    end
    gen.flush();
  endfunction

  // Runts packed against frame ends, all on the minimum gap.
  function automatic void phase_runts(input int frames);
    for (int index = 0; index < frames; index++) begin
      if ($urandom % 3 == 0) begin
        send(random_opt(64 + $urandom % 200), 0);
      end else begin
        send(random_opt($urandom % 24), ($urandom % 4 == 0) ? 1 : 0);
      end
    end
    gen.flush();
  endfunction

  // Each malformed frame stands alone, with idle around it.
  function automatic void phase_malformed(input int frames);
    byte unsigned frame[$];
    int           kind;
    int           cut;
    byte unsigned code;
    for (int index = 0; index < frames; index++) begin
      kind = $urandom % 9;
      gen.idle(ISOLATE);
      gen.to_column();
      case (kind)
        0: begin  // control character inside the data
          build_frame(frame, random_opt(8 + $urandom % 300));
          cut  = $urandom % frame.size();
          code = ($urandom % 2 == 1) ? CC_ERROR : CC_IDLE;
          gen.start();
          for (int byte_index = 0; byte_index < frame.size(); byte_index++) begin
            if (byte_index == cut) gen.put_ctrl(code);
            else gen.put_data(frame[byte_index]);
          end
          gen.put_ctrl(CC_TERM);
        end
        1: begin  // control character in the preamble
          gen.put_ctrl(CC_START);
          cut = $urandom % 7;
          repeat (cut) gen.put_data(PREAMBLE_BYTE);
          gen.put_ctrl(
              (($urandom % 3) == 0) ? CC_TERM : (($urandom % 2 == 1) ? CC_ERROR : CC_IDLE));
          put_random_data(20);
          gen.put_ctrl(CC_TERM);
        end
        2: begin  // missing terminate, the next start ends the frame
          build_frame(frame, random_opt(($urandom % 2 == 1) ? 64 + $urandom % 300 : $urandom % 40));
          gen.start();
          gen.put_frame(frame);
          while (gen.pos() % COL_BYTES != 0) gen.put_data(8'($urandom));
          send(random_opt(64 + $urandom % 300), 0);
        end
        3: begin  // stray control characters outside a frame
          repeat (8) begin
            gen.idle(1 + $urandom % 7);
            if (gen.pos() % COL_BYTES == 0) gen.idle(1);
            gen.put_ctrl(
                ($urandom % 3 == 0) ? CC_TERM : (($urandom % 2 == 1) ? CC_ERROR : CC_START));
          end
          gen.put_data(8'h55);
          gen.idle(3);
        end
        4: begin  // terminate or error at the first data byte
          gen.start();
          gen.put_ctrl(($urandom % 2 == 1) ? CC_TERM : CC_ERROR);
        end
        5: begin  // one to three data bytes
          build_frame(frame, random_opt(1 + $urandom % 3));
          gen.start();
          gen.put_frame(frame);
          gen.put_ctrl(CC_TERM);
        end
        6: begin  // start in a later lane inside the data
          build_frame(frame, random_opt(40 + $urandom % 200));
          gen.start();
          for (int byte_index = 0; byte_index < frame.size(); byte_index++) begin
            if (byte_index == 20) begin
              if ((gen.pos() % COL_BYTES) == 0) gen.put_data(frame[byte_index]);
              gen.put_ctrl(CC_START);
            end else begin
              gen.put_data(frame[byte_index]);
            end
          end
          gen.put_ctrl(CC_TERM);
        end
        7: begin  // error character ending the frame in place of the terminate
          build_frame(frame, random_opt(64 + $urandom % 300));
          gen.start();
          gen.put_frame(frame);
          gen.put_ctrl(CC_ERROR);
        end
        default: begin  // data and terminate with no start
          put_random_data(50);
          gen.put_ctrl(CC_TERM);
        end
      endcase
      gen.idle(ISOLATE);
    end
    gen.flush();
  endfunction

  // Lengths at the oversize setting and at the length limit.
  function automatic void phase_oversize();
    int           lens [$];
    byte unsigned frame[$];
    settle();
    gen.cfg.max_len = 14'(1518);
    send(random_opt(1518), ISOLATE);
    send(random_opt(1519), ISOLATE);
    send(random_opt(9216), ISOLATE);
    settle();
    gen.cfg.max_len = 14'(64);
    send(random_opt(64), ISOLATE);
    send(random_opt(65), ISOLATE);
    settle();
    gen.cfg.max_len = 14'(LEN_LIMIT);
    lens = '{16382, 16383, 16384, 16391, 16500};
    foreach (lens[index]) begin
      send(random_opt(lens[index]), ISOLATE);
    end
    // a start right after the limit
    build_frame(frame, random_opt(16383));
    gen.to_column();
    gen.start();
    gen.put_frame(frame);
    while (gen.pos() % COL_BYTES != 0) gen.put_data(8'($urandom));
    send(random_opt(100), ISOLATE);
    settle();
    gen.cfg.max_len = 14'(FRAME_MAX);
  endfunction

  // Signatures at every offset class, some ending alone in a word.
  function automatic void phase_signature();
    frame_opt_t   opt;
    int           len;
    int           last_byte;
    byte unsigned frame     [$];
    foreach (OFFSET_SET[choice]) begin
      settle();
      gen.cfg.sig_offset = 6'(OFFSET_SET[choice]);
      for (int index = 0; index < 24; index++) begin
        gen.to_column();
        if (index < 8) begin
          len = 64 + OFFSET_SET[choice] + $urandom % 400;
          last_byte = gen.pos() + PREAMBLE_BYTES + len - FCS_BYTES - 1 - OFFSET_SET[choice];
          len += int'((WORD_BYTES - last_byte % WORD_BYTES) % WORD_BYTES);
          if (index == 1) len++;
        end else if (index < 16) begin
          len = SIG_BYTES + FCS_BYTES + OFFSET_SET[choice] - 2 + $urandom % 5;
          if (len < 60) len = 60 + $urandom % 8;
        end else begin
          len = 64 + $urandom % 200;
        end
        opt = random_opt(len);
        opt.with_sig = 1'b1;
        opt.sig_offset = OFFSET_SET[choice];
        opt.bad_fcs = 1'b0;
        send(opt, pick_idle() % 40);
      end
      if (OFFSET_SET[choice] > FRAME_MIN - SIG_BYTES - FCS_BYTES) begin
        for (
            int short_len = FRAME_MIN;
            short_len < SIG_BYTES + FCS_BYTES + OFFSET_SET[choice];
            short_len++
        ) begin
          if (short_len - SIG_BYTES - FCS_BYTES - OFFSET_SET[choice] >= -PRE_BYTES) begin
            build_phantom(frame, short_len, OFFSET_SET[choice]);
            gen.to_column();
            gen.start();
            gen.put_frame(frame);
            gen.put_ctrl(CC_TERM);
            gen.idle($urandom % 20);
          end
        end
      end
    end
    settle();
    gen.cfg.sig_offset = '0;
  endfunction

  // Receive reset in the middle of a frame, then traffic from the first word.
  function automatic void phase_reset(input int variant);
    byte unsigned frame[$];
    gen.idle(ISOLATE);
    gen.to_column();
    gen.start();
    put_random_data(900);
    while (gen.pos() % WORD_BYTES != 0) gen.put_data(8'($urandom));
    gen.flush();
    put_random_data(WORD_BYTES * ($urandom % 4));
    if (variant % 4 == 3) begin  // a start in the last reset cycle is ignored
      gen.start();
      put_random_data(WORD_BYTES - PREAMBLE_BYTES);
    end else begin
      put_random_data(WORD_BYTES);
    end
    gen.flush(1'b1);
    case (variant % 4)
      0: begin  // start in column 0 of the first word after the reset
        send(random_opt(200 + $urandom % 100), 30);
      end
      1, 3: begin  // the old frame runs on and is ignored
        put_random_data(100);
        gen.put_ctrl(CC_TERM);
        gen.idle(20);
        send(random_opt(100), 20);
      end
      default: begin  // start in column 2 of the first word
        gen.idle(16);
        send(random_opt(64 + $urandom % 100), 30);
      end
    endcase
    gen.idle(ISOLATE);
    gen.flush();
  endfunction

  // Starts in every column of a word, four frame ends in it.
  function automatic void phase_dense();
    gen.idle(ISOLATE);
    gen.to_column();
    gen.start();
    put_random_data(100);
    while (gen.pos() % WORD_BYTES != 0) gen.put_data(8'($urandom));
    repeat (COL_N) gen.start();
    put_random_data(70);
    gen.put_ctrl(CC_TERM);
    gen.idle(ISOLATE);
    gen.flush();
  endfunction

  // Starts in every column of a word, the last with a control character in
  // its preamble: five frame ends in one word, the most a word can hold.
  function automatic void phase_five_ends();
    gen.idle(ISOLATE);
    gen.to_column();
    gen.start();
    put_random_data(100);
    while (gen.pos() % WORD_BYTES != 0) gen.put_data(8'($urandom));
    repeat (COL_N - 1) gen.start();
    gen.put_ctrl(CC_START);
    repeat (3) gen.put_data(PREAMBLE_BYTE);
    gen.put_ctrl(CC_ERROR);
    gen.idle(ISOLATE);
    gen.flush();
  endfunction

  // Settings that change next to the judging cycle. The frame of 150 bytes
  // with its signature at offset 10 is oversize and has no good signature
  // under the first settings, and the reverse under the second ones.
  function automatic void phase_setting_time();
    frame_opt_t opt;
    int         end_word;
    for (int change = JUDGE_LAG - 1; change <= JUDGE_LAG + 1; change++) begin
      settle();
      gen.cfg.max_len = 14'(100);
      gen.cfg.sig_offset = 6'(0);
      opt = random_opt(150);
      opt.with_sig = 1'b1;
      opt.sig_offset = 10;
      opt.bad_fcs = 1'b0;
      opt.bad_sig_crc = 1'b0;
      opt.bad_magic = 1'b0;
      send(opt, 0);
      end_word = (gen.pos() - 1) / WORD_BYTES;
      while (gen.pos() < (end_word + change) * WORD_BYTES) gen.idle(1);
      gen.flush();
      gen.cfg.max_len = 14'(200);
      gen.cfg.sig_offset = 6'(10);
    end
    settle();
    gen.cfg.max_len = 14'(FRAME_MAX);
    gen.cfg.sig_offset = '0;
    settle();
  endfunction

  // DRIVER AND CHECKS
  int cycle;

  task automatic check_outputs();
    expect_t expect_item;
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      if (stat_valid[lane] === 1'b1) begin
        seen_stat++;
        if (model.stat_q.size() == 0) begin
          $error("cycle %0d: port record lane %0d with none expected: %s", cycle, lane, rec_text(
                 stat_rec[lane]));
          errors++;
        end else begin
          expect_item = model.stat_q.pop_front();
          if (cycle - expect_item.end_word < delay_min) delay_min = cycle - expect_item.end_word;
          if (cycle - expect_item.end_word > delay_max) delay_max = cycle - expect_item.end_word;
          if (!same_rec(expect_item.rec, stat_rec[lane])) begin
            $error(
                "cycle %0d: port record lane %0d (start at byte %0d)\n  expected %s\n  seen     %s",
                cycle, lane, expect_item.start_pos, rec_text(expect_item.rec), rec_text(
                stat_rec[lane]));
            errors++;
          end
        end
      end else if (stat_valid[lane] !== 1'b0) begin
        $error("cycle %0d: port record valid unknown", cycle);
        errors++;
      end
    end
    if (rec_valid === 1'b1) begin
      seen_rec++;
      if (model.rec_q.size() == 0) begin
        $error("cycle %0d: analyzer record with none expected: %s", cycle, rec_text(rec));
        errors++;
      end else begin
        expect_item = model.rec_q.pop_front();
        if (!same_rec(expect_item.rec, rec)) begin
          $error("cycle %0d: analyzer record\n  expected %s\n  seen     %s", cycle, rec_text(
                 expect_item.rec), rec_text(rec));
          errors++;
        end
      end
    end else if (rec_valid !== 1'b0) begin
      $error("cycle %0d: analyzer record valid unknown", cycle);
      errors++;
    end
  endtask

  // The word view carries no frame fields while no frame ends or runs on, so
  // only the ones in use are compared.
  function automatic bit same_view(input rx_word_t expect_view, input rx_word_t seen);
    if (seen.data !== expect_view.data || seen.end_valid !== expect_view.end_valid ||
        seen.open !== expect_view.open) begin
      return 1'b0;
    end
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      if (expect_view.end_valid[lane] && (seen.end_start[lane] !== expect_view.end_start[lane] ||
          seen.end_pos[lane] !== expect_view.end_pos[lane])) begin
        return 1'b0;
      end
    end
    if (expect_view.end_valid[0] && seen.end_base !== expect_view.end_base) begin
      return 1'b0;
    end
    return !expect_view.open || (seen.open_len === expect_view.open_len);
  endfunction

  function automatic string view_text(input rx_word_t view);
    string text;
    text = $sformatf("ends %b base %0d open %0b len %0d", view.end_valid, view.end_base, view.open,
                     view.open_len);
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      if (view.end_valid[lane]) begin
        text = {
          text, $sformatf(" [%0d] %0d to %0d", lane, view.end_start[lane], view.end_pos[lane])
        };
      end
    end
    return text;
  endfunction

  task automatic check_word_view();
    word_expect_t expect_item;
    while (model.word_q.size() != 0 && model.word_q[0].cycle + WORD_LAG < cycle) begin
      expect_item = model.word_q.pop_front();
      $error("word of cycle %0d: no word view %0d cycles later", expect_item.cycle, WORD_LAG);
      errors++;
    end
    if (word_view.valid === 1'b1) begin
      if (model.word_q.size() == 0 || model.word_q[0].cycle + WORD_LAG != cycle) begin
        $error("cycle %0d: word view with no port word %0d cycles earlier", cycle, WORD_LAG);
        errors++;
      end else begin
        expect_item = model.word_q.pop_front();
        seen_words++;
        if (!same_view(expect_item.word, word_view)) begin
          $error("word of cycle %0d: word view\n  expected %s\n  seen     %s", expect_item.cycle,
                 view_text(expect_item.word), view_text(word_view));
          errors++;
        end
      end
    end else if (word_view.valid !== 1'b0) begin
      $error("cycle %0d: word view valid unknown", cycle);
      errors++;
    end
  endtask

  task automatic drive_word(input word_t word, input an_cfg_t judge_cfg);
    @(negedge clk);
    check_outputs();
    check_word_view();
    if (word.rst && (model.stat_q.size() != 0 || model.rec_q.size() != 0)) begin
      $error("stimulus: receive reset with records still due");
      errors++;
    end
    rst_n    <= !word.rst;
    mii_data <= word.data;
    mii_ctrl <= word.ctrl;
    cfg      <= word.cfg;
    for (int col = 0; col < COL_N; col++) begin
      col_ts[col] <= col_stamp(cycle - RX_STAMP_LAG, col);
    end
    model.put_word(word, cycle, judge_cfg);
    cycle++;
  endtask

  function automatic word_t idle_word(input bit rst);
    word_t word;
    word.data = {WORD_BYTES{CC_IDLE}};
    word.ctrl = '1;
    word.rst  = rst;
    word.cfg  = gen.cfg;
    return word;
  endfunction

  initial begin
    word_t wire_words[$];
    errors = 0;
    seen_stat = 0;
    seen_rec = 0;
    seen_words = 0;
    delay_min = WATCHDOG_CYCLES;
    delay_max = 0;
    cycle = 0;
    gen = new();
    model = new();
    rst_n = 1'b0;
    mii_data = '0;
    mii_ctrl = '0;
    cfg = gen.cfg;
    foreach (col_ts[col]) col_ts[col] = '0;

    // build the whole wire first
    phase_traffic(300);
    phase_runts(200);
    phase_malformed(120);
    phase_signature();
    phase_oversize();
    phase_setting_time();
    for (int variant = 0; variant < 8; variant++) begin
      phase_reset(variant);
      phase_traffic(20);
    end
    settle();
    gen.cfg.sig_offset = 6'($urandom % 64);
    phase_traffic(200);
    phase_runts(100);
    phase_dense();
    phase_five_ends();
    gen.to_word();
    gen.flush();
    $display("tb_rx_dec: %0d words of stimulus", gen.words.size());

    for (int index = 0; index < RESET_CYCLES; index++) begin
      wire_words.push_back(idle_word(1'b1));
    end
    while (gen.words.size() != 0) begin
      wire_words.push_back(gen.words.pop_front());
    end
    for (int index = 0; index < DRAIN_CYCLES; index++) begin
      wire_words.push_back(idle_word(1'b0));
    end
    foreach (wire_words[index]) begin
      drive_word(wire_words[index],
                 wire_words[(index + JUDGE_LAG < wire_words.size()) ? index + JUDGE_LAG :
                                   wire_words.size() - 1].cfg);
    end

    if (model.stat_q.size() != 0 || model.rec_q.size() != 0) begin
      $error("%0d port and %0d analyzer records never seen", model.stat_q.size(),
             model.rec_q.size());
      errors++;
    end
    $display(
        "tb_rx_dec: %0d frames (%0d code, %0d FCS, %0d runt, %0d oversize, %0d at the limit, %0d good signature)",
        model.n_frames, model.n_code, model.n_fcs, model.n_runt, model.n_oversize, model.n_limit,
        model.n_sig_ok);
    $display(
        "tb_rx_dec: starts by column %0d %0d %0d %0d, %0d one-byte gaps, %0d words with two ends",
        model.n_start_col[0], model.n_start_col[1], model.n_start_col[2], model.n_start_col[3],
        model.n_gap_one, model.n_two_ends);
    $display("tb_rx_dec: %0d signatures with one byte in the last word, most ends in a word %0d",
             model.n_sig_split_one, model.max_ends_in_word);
    if (model.max_ends_in_word != STAT_LANES) begin
      $error("no word with %0d frame ends", STAT_LANES);
      errors++;
    end
    foreach (OFFSET_SET[choice]) begin
      if (model.n_sig_offset_ok[OFFSET_SET[choice]] == 0) begin
        $error("no good signature seen at offset %0d", OFFSET_SET[choice]);
        errors++;
      end
    end
    $display(
        "tb_rx_dec: %0d port and %0d analyzer records checked, %0d to %0d cycles after the end word",
        seen_stat, seen_rec, delay_min, delay_max);
    $display("tb_rx_dec: %0d word views checked, %0d cycles after the port", seen_words, WORD_LAG);
    if (model.word_q.size() > WORD_LAG) begin
      $error("%0d word views never seen", model.word_q.size());
      errors++;
    end
    if (seen_stat != model.n_frames) begin
      $error("records seen %0d, frames %0d", seen_stat, model.n_frames);
      errors++;
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_rx_dec failed");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "tb_rx_dec: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
