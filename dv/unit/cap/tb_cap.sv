// Capture unit behind the receive decoder, against a model of the ring.
module tb_cap;
  import vt_pkg::*;

  localparam int RING = 65536;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int MATCH_OFFSETS[5] = '{21, 0, 7, 29, 45};
  localparam logic [19:0] CAP_CMD = 20'h00200;
  localparam logic [19:0] CAP_STATUS = 20'h00204;
  localparam logic [19:0] CAP_SLICE = 20'h00208;
  localparam logic [19:0] CAP_PRE = 20'h0020C;
  localparam logic [19:0] CAP_POST = 20'h00210;
  localparam logic [19:0] CAP_TRIG_MASK = 20'h00214;
  localparam logic [19:0] CAP_MATCH_OFFSET = 20'h00218;
  localparam logic [19:0] CAP_MATCH_DATA = 20'h00220;
  localparam logic [19:0] CAP_MATCH_MASK = 20'h00230;
  localparam logic [19:0] CAP_TRIG_POS = 20'h00240;
  localparam logic [19:0] CAP_FIRST_POS = 20'h00244;
  localparam logic [19:0] CAP_WRITE_POS = 20'h00248;
  localparam logic [19:0] CAP_RECORDS = 20'h0024C;
  localparam logic [19:0] CAP_TRIG_INDEX = 20'h00250;
  localparam logic [19:0] CAP_SKIP_WORD = 20'h00254;
  localparam logic [19:0] CAP_SKIP_BUSY = 20'h00258;
  localparam logic [19:0] RING_BASE = 20'h80000;

  // DUT
  logic                      clk;
  logic                      rst_n;
  logic                      path_rst_n;
  logic         [MII_DW-1:0] mii_data;
  logic         [MII_CW-1:0] mii_ctrl;
  rx_ts_t                    col_ts     [     COL_N];
  an_cfg_t                   an_cfg;
  logic                      stat_valid [STAT_LANES];
  rx_rec_t                   stat_rec   [STAT_LANES];
  logic                      rec_valid;
  rx_rec_t                   rec;
  rx_word_t                  word;
  seq_verdict_t              verdict;
  logic                      range_err;
  win_req_t                  win_req;
  win_rsp_t                  win_rsp;

  vt_rx_dec u_dec (
      .i_clk       (clk),
      .i_rst_n     (path_rst_n),
      .i_mii_data  (mii_data),
      .i_mii_ctrl  (mii_ctrl),
      .i_col_ts    (col_ts),
      .i_cfg       (an_cfg),
      .o_stat_valid(stat_valid),
      .o_stat_rec  (stat_rec),
      .o_rec_valid (rec_valid),
      .o_rec       (rec),
      .o_word      (word)
  );

  vt_cap u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_path_rst_n(path_rst_n),
      .i_word      (word),
      .i_rec_valid (stat_valid),
      .i_rec       (stat_rec),
      .i_verdict   (verdict),
      .i_range_err (range_err),
      .i_win_req   (win_req),
      .o_win_rsp   (win_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int cycle;
  int errors;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  always_comb begin
    for (int col = 0; col < COL_N; col++) begin
      col_ts[col].sec  = 32'(cycle / 390625);
      col_ts[col].ns   = 32'(cycle);
      col_ts[col].frac = 8'(col * 64 + cycle % 64);
    end
  end

  // VERDICTS
  // Analyzer records get a random sequence verdict 5 cycles later and a
  // latency verdict 3 cycles later, as the analyzers give them.
  typedef struct {
    seq_class_e cls;
    logic       lost;
    logic       range_err;
  } verdict_t;

  verdict_t       given    [$];
  logic     [6:0] rec_pipe;
  verdict_t       pick_pipe[7];

  always @(posedge clk) begin
    verdict_t pick;
    int roll;
    roll = $urandom % 100;
    pick.cls = (roll < 55) ? SEQ_IN_ORDER : (roll < 65) ? SEQ_REORDERED : (roll < 72) ? SEQ_DUPLICATE :
        (roll < 78) ? SEQ_LATE : (roll < 84) ? SEQ_UNTRACKED : SEQ_NONE;
    pick.lost = (pick.cls == SEQ_IN_ORDER) && ($urandom % 5 == 0);
    pick.range_err = ($urandom % 6 == 0);
    if (!path_rst_n) begin
      rec_pipe <= '0;
    end else begin
      rec_pipe <= {rec_pipe[5:0], rec_valid};
    end
    pick_pipe[0] <= pick;
    for (int stage = 1; stage < 7; stage++) pick_pipe[stage] <= pick_pipe[stage-1];
  end

  always_comb begin
    verdict = '0;
    verdict.valid = rec_pipe[4];
    verdict.cls = rec_pipe[4] ? pick_pipe[4].cls : SEQ_NONE;
    verdict.lost_added = (rec_pipe[4] && pick_pipe[4].lost) ? 32'd2 : 32'd0;
    range_err = rec_pipe[2] && pick_pipe[2].range_err;
  end

  // Observed records of every lane in lane order, each with the verdict it
  // was given. Later lanes are runts and get none.
  typedef struct {
    rx_rec_t  rec;
    verdict_t verdict;
  } seen_t;

  seen_t   seen           [$];
  rx_rec_t lane_pipe      [5] [STAT_LANES];
  logic    lane_valid_pipe[5] [STAT_LANES];

  always @(posedge clk) begin
    if (!path_rst_n) begin
      lane_valid_pipe <= '{default: '{default: 1'b0}};
    end else begin
      lane_valid_pipe[0] <= stat_valid;
      for (int stage = 1; stage < 5; stage++) lane_valid_pipe[stage] <= lane_valid_pipe[stage-1];
    end
    lane_pipe[0] <= stat_rec;
    for (int stage = 1; stage < 5; stage++) lane_pipe[stage] <= lane_pipe[stage-1];
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      if (path_rst_n && lane_valid_pipe[4][lane]) begin
        seen_t entry;
        entry.rec = lane_pipe[4][lane];
        entry.verdict = '{cls: SEQ_NONE, lost: 1'b0, range_err: 1'b0};
        if (lane == 0 && !lane_pipe[4][lane].runt) begin
          entry.verdict.cls = verdict.cls;
          entry.verdict.lost = (verdict.cls == SEQ_IN_ORDER) && (verdict.lost_added != 0);
          entry.verdict.range_err = pick_pipe[4].range_err;
        end
        seen.push_back(entry);
      end
    end
  end

  // WIRE
  // Byte stream with a control flag per byte, sent one word per cycle.
  typedef struct {
    int           start;    // stream position of the start character
    int           finish;   // stream position of the byte that ends it
    byte unsigned data[$];
  } frame_t;

  bit     [8:0] stream                                    [$];
  int           sent;  // stream bytes already on the wire
  frame_t       frames                                    [$];

  function automatic int pos();
    return sent + stream.size();
  endfunction

  function automatic void put_idle(input int count);
    repeat (count) stream.push_back({1'b1, CC_IDLE});
  endfunction

  function automatic void to_column();
    while (pos() % COL_BYTES != 0) put_idle(1);
  endfunction

  // A frame of len bytes ended by end_code, starting at the next column.
  function automatic void put_frame(input int len, input byte unsigned end_code,
                                    ref byte unsigned body[$]);
    frame_t frame;
    to_column();
    frame.start = pos();
    stream.push_back({1'b1, CC_START});
    repeat (6) stream.push_back({1'b0, PREAMBLE_BYTE});
    stream.push_back({1'b0, SFD_BYTE});
    for (int index = 0; index < len; index++) begin
      stream.push_back({1'b0, body[index]});
      frame.data.push_back(body[index]);
    end
    frame.finish = pos();
    stream.push_back({1'b1, end_code});
    frames.push_back(frame);
  endfunction

  function automatic void add_fcs(ref byte unsigned body[$]);
    logic [31:0] crc;
    crc = '1;
    foreach (body[index]) begin
      crc ^= 32'(body[index]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    crc = ~crc;
    for (int part = 0; part < 4; part++) body.push_back(crc[8*part+:8]);
  endfunction

  // Random bytes with a good FCS, or plain random bytes below four.
  function automatic void random_body(input int len, ref byte unsigned body[$]);
    body.delete();
    for (int index = 0; index < ((len < 4) ? len : len - 4); index++) body.push_back(8'($urandom));
    if (len >= 4) add_fcs(body);
  endfunction

  function automatic void random_frame(input int len, input byte unsigned end_code);
    byte unsigned body[$];
    random_body(len, body);
    put_frame(len, end_code, body);
  endfunction

  task automatic send_stream();
    while (stream.size() >= WORD_BYTES) begin
      @(negedge clk);
      for (int index = 0; index < WORD_BYTES; index++) begin
        {mii_ctrl[index], mii_data[8*index+:8]} = stream.pop_front();
      end
      sent += WORD_BYTES;
    end
  endtask

  task automatic idle_cycles(input int count);
    to_column();
    while (pos() % WORD_BYTES != 0) put_idle(1);
    send_stream();
    repeat (count) begin
      @(negedge clk);
      mii_data = {WORD_BYTES{CC_IDLE}};
      mii_ctrl = '1;
      sent += WORD_BYTES;
    end
  endtask

  // HOST WINDOW
  task automatic win_access(input bit we, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited;
    @(negedge clk);
    win_req.valid = 1'b1;
    win_req.we    = we;
    win_req.addr  = addr;
    win_req.wdata = wdata;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!win_rsp.ack && waited < 64);
    if (!win_rsp.ack) begin
      $error("window access to %h not answered", addr);
      errors++;
    end
    rdata = win_rsp.rdata;
    err = win_rsp.err;
    win_req = '0;
  endtask

  task automatic wr(input logic [19:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit err;
    win_access(1'b1, addr, wdata, rdata, err);
    if (err) begin
      $error("write of %h answered with an error", addr);
      errors++;
    end
  endtask

  task automatic rd(input logic [19:0] addr, output logic [31:0] rdata);
    bit err;
    win_access(1'b0, addr, '0, rdata, err);
    if (err) begin
      $error("read of %h answered with an error", addr);
      errors++;
    end
  endtask

  task automatic expect_reg(input logic [19:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    rd(addr, rdata);
    if (rdata !== value) begin
      $error("%s: %s read %h, expected %h", test_name, what, rdata, value);
      errors++;
    end
  endtask

  // SCENARIO CONFIGURATION
  int cfg_slice;
  int cfg_pre;
  int cfg_post;
  int cfg_mask;
  int cfg_offset;
  byte unsigned cfg_data[16];
  byte unsigned cfg_bits[16];
  int first_frame;  // first frame sent after the ARM
  int seen_first;
  bit seen_from_end;  // the first record after the ARM is found by counting back  // first observed record after the ARM
  int host_after;  // records completed before a host TRIGGER, -1 without one

  task automatic configure();
    wr(CAP_SLICE, cfg_slice);
    wr(CAP_PRE, cfg_pre);
    wr(CAP_POST, cfg_post);
    wr(CAP_TRIG_MASK, cfg_mask);
    wr(CAP_MATCH_OFFSET, cfg_offset);
    for (int word = 0; word < 4; word++) begin
      wr(CAP_MATCH_DATA + 20'(4 * word), {
         cfg_data[4*word+3], cfg_data[4*word+2], cfg_data[4*word+1], cfg_data[4*word]});
      wr(CAP_MATCH_MASK + 20'(4 * word), {
         cfg_bits[4*word+3], cfg_bits[4*word+2], cfg_bits[4*word+1], cfg_bits[4*word]});
    end
  endtask

  task automatic arm();
    idle_cycles(8);
    configure();
    first_frame = frames.size();
    seen_first = seen.size();
    host_after = -1;
    seen_from_end = 1'b0;
    wr(CAP_CMD, 32'h1);
    idle_cycles(8);
  endtask

  // MODEL
  // A record is held from the word of its frame's start until its header is
  // in the ring. Headers go in in record order, at least HOLD_MIN cycles after
  // the word of their frame's end, and at most HOLD_MAX cycles after it or a
  // cycle after the header before. The longer waits behind frame bytes or
  // ring reads are left out: where a test has many records in flight, its
  // frames are short and the ring is read only after the capture. A frame
  // that starts while HOLD_LIMIT records are held is skipped. A stimulus in
  // which the bounds leave the outcome open is an error.
  localparam int HOLD_MIN = 12;
  localparam int HOLD_MAX = 24;
  localparam int HOLD_LIMIT = 28;

  bit ambiguous;
  int held_end[$];  // word of the frame end of each record kept
  int held_latest[$];  // latest word its header can go in

  function automatic int latest_release(input int end_word);
    int latest;
    latest = end_word + HOLD_MAX;
    if (held_latest.size() != 0 && held_latest[$] + 1 > latest) latest = held_latest[$] + 1;
    return latest;
  endfunction

  function automatic bit skipped(input int index);
    int start_word;
    int surely;
    int maybe;
    start_word = frames[index].start / WORD_BYTES;
    surely = 0;
    maybe = 0;
    foreach (held_end[other]) begin
      if (start_word < held_end[other] + HOLD_MIN) surely++;
      if (start_word < held_latest[other]) maybe++;
    end
    if (surely < HOLD_LIMIT && maybe >= HOLD_LIMIT) ambiguous = 1'b1;
    return surely >= HOLD_LIMIT;
  endfunction

  function automatic bit frame_matches(input int index);
    for (int part = 0; part < 16; part++) begin
      if (cfg_bits[part] != 0) begin
        if (cfg_offset + part >= frames[index].data.size()) return 1'b0;
        if (((frames[index].data[cfg_offset+part] ^ cfg_data[part]) & cfg_bits[part]) != 0)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  typedef struct {
    int frame;
    int seen;
    int pos;
    int size;
    int stored;
  } rec_t;

  rec_t recs[$];
  int skipped_frames[$];
  int skip_busy;

  // Records since the ARM in order, with their positions. Every frame has an
  // observed decoder record, kept or not.
  function automatic void build_records(input int last_frame);
    int next_pos;
    held_end.delete();
    held_latest.delete();
    recs.delete();
    skipped_frames.delete();
    skip_busy = 0;
    ambiguous = 1'b0;
    next_pos  = 0;
    for (int index = first_frame; index < last_frame; index++) begin
      rec_t entry;
      if (skipped(index)) begin
        skipped_frames.push_back(index);
        continue;
      end
      held_latest.push_back(latest_release(frames[index].finish / WORD_BYTES));
      held_end.push_back(frames[index].finish / WORD_BYTES);
      entry.frame = index;
      entry.seen = seen_from_end ? seen.size() - (last_frame - index) : seen_first + index - first_frame;
      entry.stored = (frames[index].data.size() < cfg_slice) ? frames[index].data.size() : cfg_slice;
      entry.size = 16 + 8 * ((entry.stored + 7) / 8);
      entry.pos = next_pos;
      next_pos = (next_pos + entry.size) % RING;
      recs.push_back(entry);
    end
  endfunction

  function automatic bit record_hits(input int r);
    seen_t obs;
    int classes;
    obs = seen[recs[r].seen];
    classes = 0;
    classes |= obs.rec.fcs_err << 0;
    classes |= obs.rec.runt << 1;
    classes |= obs.rec.oversize << 2;
    classes |= obs.rec.code_err << 3;
    classes |= obs.verdict.lost << 4;
    classes |= (obs.verdict.cls == SEQ_DUPLICATE) << 5;
    classes |= (obs.verdict.cls == SEQ_REORDERED) << 6;
    classes |= (obs.verdict.cls == SEQ_LATE) << 7;
    classes |= obs.verdict.range_err << 8;
    classes |= frame_matches(recs[r].frame) << 9;
    return ((classes & cfg_mask) != 0) || (host_after >= 0 && r >= host_after);
  endfunction

  // Reads the ring and compares records first to last with the model.
  task automatic check_ring(input int first, input int last, input int trig);
    logic [31:0] word;
    for (int r = first; r <= last; r++) begin
      seen_t obs;
      logic [31:0] expect_hdr[4];
      int base;
      obs = seen[recs[r].seen];
      if (obs.rec.len != frames[recs[r].frame].data.size()) begin
        $error("%s: record %0d length %0d, frame sent with %0d", test_name, r, obs.rec.len,
               frames[recs[r].frame].data.size());
        errors++;
      end
      expect_hdr[0] = obs.rec.rx_ts.sec;
      expect_hdr[1] = obs.rec.rx_ts.ns;
      expect_hdr[2] = {
        1'b0,
        r == trig,
        14'(recs[r].stored),
        obs.verdict.range_err,
        obs.verdict.lost,
        14'(obs.rec.len)
      };
      expect_hdr[3] = {
        3'(obs.verdict.cls),
        obs.rec.sig_ok,
        obs.rec.code_err,
        obs.rec.oversize,
        obs.rec.runt,
        obs.rec.fcs_err,
        obs.rec.rx_ts.frac,
        obs.rec.stream
      };
      base = recs[r].pos;
      for (int index = 0; index < 4; index++) begin
        rd(RING_BASE + 20'((base + 4 * index) % RING), word);
        if (word !== expect_hdr[index]) begin
          $error("%s: record %0d header word %0d read %h, expected %h", test_name, r, index, word,
                 expect_hdr[index]);
          errors++;
        end
      end
      for (int index = 0; index < recs[r].size - 16; index += 4) begin
        logic [31:0] expect_word;
        for (int part = 0; part < 4; part++) begin
          expect_word[8*part+:8] = (index + part < recs[r].stored) ?
              frames[recs[r].frame].data[index+part] : 8'h00;
        end
        rd(RING_BASE + 20'((base + 16 + index) % RING), word);
        if (word !== expect_word) begin
          $error("%s: record %0d bytes %0d read %h, expected %h", test_name, r, index, word,
                 expect_word);
          errors++;
          break;
        end
      end
    end
  endtask

  // Checks the status after a capture that ran to its end or was stopped.
  task automatic check_capture(input bit stopped_by_host);
    int trig;
    int last;
    int first;
    int wrapped;
    int reached;
    logic [31:0] status;

    build_records(frames.size());
    if (ambiguous) begin
      $error("%s: the stimulus leaves open whether a frame is skipped", test_name);
      errors++;
      return;
    end
    if (!seen_from_end && (seen.size() - seen_first != frames.size() - first_frame)) begin
      $error("%s: %0d decoder records after the ARM, %0d frames sent", test_name,
             seen.size() - seen_first, frames.size() - first_frame);
      errors++;
      return;
    end

    trig = -1;
    for (int r = cfg_pre; r < recs.size(); r++) begin
      if (record_hits(r)) begin
        trig = r;
        break;
      end
    end
    if (stopped_by_host && (trig < 0 || trig + cfg_post >= recs.size())) begin
      last = recs.size() - 1;
    end else begin
      last = (trig < 0) ? -1 : trig + cfg_post;
    end
    if (!stopped_by_host && (trig < 0 || last >= recs.size())) begin
      $error("%s: the stimulus does not reach the end of the capture", test_name);
      errors++;
      return;
    end

    // frames skipped while the capture ran
    foreach (skipped_frames[index]) begin
      if (last + 1 >= recs.size() || skipped_frames[index] < recs[last+1].frame) skip_busy++;
    end

    if (trig >= 0 && trig <= last) begin
      first = trig - cfg_pre;
    end else begin
      first = last + 1 - ((last + 1 < cfg_pre) ? last + 1 : cfg_pre);
    end
    reached = 0;
    for (int r = 0; r <= last; r++) reached += recs[r].size;
    wrapped = (reached >= RING);

    $display("%s: %0d records, %0d skipped, trigger %0d, last %0d, first %0d, wrapped %0d",
             test_name, recs.size(), skip_busy, trig, last, first, wrapped);

    rd(CAP_STATUS, status);
    expect_reg(CAP_STATUS, {28'd0, 1'(wrapped), 1'b1, 1'(trig >= 0 && trig <= last), 1'b0},
               "status");
    expect_reg(CAP_RECORDS, last + 1, "records");
    expect_reg(CAP_WRITE_POS, (last >= 0) ? (recs[last].pos + recs[last].size) % RING : 0,
               "write position");
    if (trig >= 0 && trig <= last) begin
      expect_reg(CAP_TRIG_INDEX, trig, "trigger index");
      expect_reg(CAP_TRIG_POS, recs[trig].pos, "trigger position");
    end
    expect_reg(CAP_FIRST_POS,
               (first <= last) ? recs[first].pos :
               (last >= 0 ? (recs[last].pos + recs[last].size) % RING : 0),
               "first position");
    expect_reg(CAP_SKIP_WORD, 0, "frames skipped in a word");
    expect_reg(CAP_SKIP_BUSY, skip_busy, "frames skipped with every place held");
    if (first <= last) check_ring(first, last, (trig >= 0 && trig <= last) ? trig : -1);
  endtask

  task automatic path_reset(input int cycles);
    @(negedge clk);
    path_rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    path_rst_n = 1'b1;
    seen.delete();
  endtask

  task automatic defaults();
    cfg_slice = 16383;
    cfg_pre = 0;
    cfg_post = 0;
    cfg_mask = 0;
    cfg_offset = 0;
    foreach (cfg_data[index]) cfg_data[index] = 0;
    foreach (cfg_bits[index]) cfg_bits[index] = 0;
  endtask

  // TESTS
  // 64-byte frames at line rate (starts 80 and 88 bytes apart), full slice,
  // an FCS error triggers.
  task automatic test_line_rate();
    test_name = "line_rate";
    defaults();
    cfg_pre  = 40;
    cfg_post = 60;
    cfg_mask = 1 << 0;
    arm();
    for (int index = 0; index < 400; index++) begin
      byte unsigned body[$];
      random_body(64, body);
      if (index == 200) body[10] = ~body[10];  // FCS no longer holds
      put_frame(64, CC_TERM, body);
      put_idle((index % 2 == 0) ? 15 : 7);
    end
    idle_cycles(200);
    check_capture(1'b0);
  endtask

  // Masked field match over a word boundary, with frames started in every column.
  task automatic test_match(input int offset);
    int target;
    test_name = $sformatf("match_%0d", offset);
    defaults();
    cfg_slice = 100;
    cfg_pre = 3;
    cfg_post = 4;
    cfg_mask = 1 << 9;
    cfg_offset = offset;
    for (int part = 0; part < 16; part++) begin
      cfg_data[part] = 8'($urandom);
      cfg_bits[part] = (part % 5 == 2) ? 8'h00 : (part == 7) ? 8'h0F : 8'hFF;
    end
    arm();
    target = 30;
    for (int index = 0; index < 60; index++) begin
      byte unsigned body[$];
      int len;
      len = 64 + $urandom % 200;
      for (int part = 0; part < len - 4; part++) body.push_back(8'($urandom));
      if (index == target) begin
        for (int part = 0; part < 16; part++) begin
          body[cfg_offset+part] = (body[cfg_offset+part] & ~cfg_bits[part]) |
              (cfg_data[part] & cfg_bits[part]);
        end
      end else if (index == target - 5) begin
        // a near miss: every byte but one in its masked bits
        for (int part = 0; part < 16; part++) begin
          body[cfg_offset+part] = (body[cfg_offset+part] & ~cfg_bits[part]) |
              (cfg_data[part] & cfg_bits[part]);
        end
        body[cfg_offset+8] ^= 8'h04;
      end
      add_fcs(body);
      put_frame(len, CC_TERM, body);
      put_idle(8 * ($urandom % 4) + $urandom % 8);
    end
    idle_cycles(200);
    check_capture(1'b0);
  endtask

  // Long frames that wrap the ring, a runt trigger, a slice of 9,216.
  task automatic test_wrap();
    test_name = "wrap";
    defaults();
    cfg_slice = 9216;
    cfg_pre   = 2;
    cfg_post  = 2;
    cfg_mask  = 1 << 1;
    arm();
    for (int index = 0; index < 24; index++) begin
      random_frame(1000 + $urandom % 8217, CC_TERM);
      put_idle(12);
    end
    random_frame(9216, CC_TERM);
    put_idle(12);
    random_frame(40, CC_TERM);  // runt
    put_idle(12);
    for (int index = 0; index < 4; index++) begin
      random_frame(64 + $urandom % 9153, CC_TERM);
      put_idle(12);
    end
    idle_cycles(200);
    check_capture(1'b0);
  endtask

  // The trigger record starts where the ring wraps (over = 0), or straddles
  // the end of the ring by over bytes.
  task automatic test_wrap_trigger(input int over);
    test_name = $sformatf("wrap_trigger_%0d", over);
    defaults();
    cfg_pre  = 1;
    cfg_post = 2;
    cfg_mask = 1 << 0;
    arm();
    for (int index = 0; index < 40; index++) begin
      random_frame(1600, CC_TERM);
      put_idle(12);
    end
    random_frame(65536 - 40 * 1616 - over - 16, CC_TERM);
    put_idle(12);
    begin
      byte unsigned body[$];
      random_body(64, body);
      body[3] = ~body[3];
      put_frame(64, CC_TERM, body);
      put_idle(12);
    end
    for (int index = 0; index < 4; index++) begin
      random_frame(64 + $urandom % 400, CC_TERM);
      put_idle(12);
    end
    idle_cycles(200);
    check_capture(1'b0);
  endtask

  // ARM again while the record of the last frame is still in flight: that
  // record belongs to the earlier run and must not reach the new ring.
  task automatic test_rearm();
    int seen_at_arm;
    test_name = "rearm";
    defaults();
    cfg_pre  = 2;
    cfg_post = 3;
    cfg_mask = 1 << 3;
    arm();
    for (int index = 0; index < 20; index++) begin
      random_frame(64 + $urandom % 300, CC_TERM);
      put_idle(12);
    end
    idle_cycles(1);
    seen_at_arm = seen.size();
    wr(CAP_CMD, 32'h1);
    first_frame   = frames.size();
    seen_from_end = 1'b1;
    idle_cycles(20);
    for (int index = 0; index < 12; index++) begin
      random_frame(64 + $urandom % 300, (index == 6) ? CC_ERROR : CC_TERM);
      put_idle(12);
    end
    idle_cycles(200);
    check_capture(1'b0);
    if (seen.size() - seen_at_arm <= 12) begin
      $error("rearm: %0d records after the ARM, expected 12 and those in flight",
             seen.size() - seen_at_arm);
      errors++;
    end
  endtask

  // Header alone, runts, code errors, frames cut in their preamble and two
  // short frames ending in one word, a host trigger.
  task automatic test_short();
    test_name = "short";
    defaults();
    cfg_slice = 0;
    cfg_pre   = 5;
    cfg_post  = 6;
    arm();
    for (int index = 0; index < 40; index++) begin
      int roll;
      roll = $urandom % 6;
      if (roll == 0) begin
        random_frame(1 + $urandom % 8, CC_TERM);
        random_frame(1 + $urandom % 6, CC_TERM);
      end else if (roll == 1) begin
        random_frame(64 + $urandom % 100, CC_ERROR);
      end else if (roll == 2) begin
        random_frame($urandom % 63, CC_TERM);
      end else begin
        random_frame(64 + $urandom % 100, CC_TERM);
      end
      put_idle($urandom % 20);
    end
    idle_cycles(100);
    host_after = seen.size() - seen_first;
    wr(CAP_CMD, 32'h4);
    for (int index = 0; index < 20; index++) begin
      random_frame(64 + $urandom % 100, CC_TERM);
      put_idle($urandom % 20);
    end
    idle_cycles(200);
    check_capture(1'b0);
  endtask

  // STOP without a trigger keeps the last PRE records.
  // One header-only record per receive word with the largest PRE. The lookup of
  // the first record kept meets the record after the trigger, whose start
  // would overwrite the one wanted.
  task automatic test_deep_pre();
    test_name = "deep_pre";
    defaults();
    cfg_slice = 0;
    cfg_pre   = 2047;
    cfg_post  = 5;
    cfg_mask  = 1 << 0;
    arm();
    for (int index = 0; index < 2120; index++) begin
      byte unsigned body[$];
      random_body(16, body);
      if (index == 2100) body[3] = ~body[3];  // FCS no longer holds
      put_frame(16, CC_TERM, body);
      put_idle(WORD_BYTES - COL_BYTES - 16 - 1);
    end
    idle_cycles(200);
    check_capture(1'b0);
  endtask

  task automatic test_stop();
    test_name = "stop";
    defaults();
    cfg_slice = 33;
    cfg_pre   = 7;
    cfg_post  = 0;
    arm();
    for (int index = 0; index < 30; index++) begin
      random_frame(64 + $urandom % 300, CC_TERM);
      put_idle(12);
    end
    idle_cycles(100);
    wr(CAP_CMD, 32'h2);
    idle_cycles(20);
    check_capture(1'b1);
  endtask

  // Receive-path reset in mid-capture, the status read in the first cycle after.
  task automatic test_reset();
    logic [31:0] rdata;
    bit err;
    test_name = "reset";
    defaults();
    cfg_slice = 64;
    cfg_pre   = 1;
    cfg_post  = 1000;
    cfg_mask  = 1 << 0;
    arm();
    for (int index = 0; index < 20; index++) begin
      random_frame(64 + $urandom % 300, CC_TERM);
      put_idle(12);
    end
    send_stream();
    fork
      begin
        for (int index = 0; index < 20; index++) begin
          random_frame(64 + $urandom % 300, CC_TERM);
          put_idle(12);
        end
        send_stream();
      end
      begin
        repeat (30) @(negedge clk);
        path_rst_n = 1'b0;
        repeat (5) @(negedge clk);
        path_rst_n = 1'b1;
        win_req.valid = 1'b1;
        win_req.we    = 1'b0;
        win_req.addr  = CAP_STATUS;
        do @(negedge clk); while (!win_rsp.ack);
        rdata = win_rsp.rdata;
        err = win_rsp.err;
        win_req = '0;
        if (err || rdata != 0) begin
          $error("reset: status after the reset read %h, error %0d", rdata, err);
          errors++;
        end
      end
    join
    seen.delete();
    idle_cycles(100);
    expect_reg(CAP_RECORDS, 0, "records after the reset");
    expect_reg(CAP_WRITE_POS, 0, "write position after the reset");
    expect_reg(CAP_SLICE, 64, "slice kept through the reset");
    // the capture runs again after a new ARM
    test_name = "after_reset";
    cfg_pre   = 2;
    cfg_post  = 3;
    cfg_mask  = 1 << 3;
    arm();
    for (int index = 0; index < 12; index++) begin
      random_frame(64 + $urandom % 300, (index == 6) ? CC_ERROR : CC_TERM);
      put_idle(12);
    end
    idle_cycles(200);
    check_capture(1'b0);
  endtask

  // A runt that ends second in its word fires the runt trigger. Each pair is
  // a 64-byte frame ending in column 0 and a runt started in column 1.
  task automatic test_runt_second(input int post);
    test_name = $sformatf("runt_second_%0d", post);
    defaults();
    cfg_slice = 40;
    cfg_pre   = 6;
    cfg_post  = post;
    cfg_mask  = 1 << 1;
    arm();
    for (int index = 0; index < 12; index++) begin
      while (pos() % WORD_BYTES != WORD_BYTES - COL_BYTES) put_idle(1);
      random_frame(64, CC_TERM);
      if (index >= 8) random_frame(1 + $urandom % 15, CC_TERM);
      put_idle(12);
    end
    idle_cycles(200);
    if (frames[first_frame+9].finish / WORD_BYTES != frames[first_frame+8].finish / WORD_BYTES) begin
      $error("%s: the first runt does not end second in its word", test_name);
      errors++;
    end
    check_capture(1'b0);
  endtask

  // Frames cut in their preamble by the next start, one start in every
  // column, the last one ended by a terminate.
  task automatic put_runt_burst(input int count);
    to_column();
    for (int index = 0; index < count; index++) begin
      frame_t frame;
      frame.start  = pos();
      frame.finish = pos() + COL_BYTES;
      stream.push_back({1'b1, CC_START});
      repeat (6) stream.push_back({1'b0, PREAMBLE_BYTE});
      stream.push_back({1'b0, SFD_BYTE});
      frames.push_back(frame);
    end
    stream.push_back({1'b1, CC_TERM});
  endtask

  // Back-to-back minimum runts at four a word after a quiet line: the first 28
  // are kept and the rest of the burst is skipped. A STOP ends the capture.
  task automatic test_runt_burst(input int count);
    test_name = $sformatf("runt_burst_%0d", count);
    defaults();
    cfg_slice = 64;
    cfg_pre   = 100;
    arm();
    to_column();
    while (pos() % WORD_BYTES != 0) put_idle(1);
    put_runt_burst(count);
    idle_cycles(100);
    for (int index = 0; index < 4; index++) begin
      random_frame(64 + $urandom % 100, CC_TERM);
      put_idle(12);
    end
    idle_cycles(100);
    wr(CAP_CMD, 32'h2);
    idle_cycles(20);
    check_capture(1'b1);
  endtask

  // Ring window rules: writes and unmapped offsets answer with an error.
  task automatic test_window();
    logic [31:0] rdata;
    bit err;
    test_name = "window";
    win_access(1'b1, RING_BASE, 32'h1234, rdata, err);
    if (!err) begin
      $error("window: ring write answered OKAY");
      errors++;
    end
    win_access(1'b0, 20'h0025C, '0, rdata, err);
    if (!err) begin
      $error("window: unmapped capture offset answered OKAY");
      errors++;
    end
    win_access(1'b1, CAP_STATUS, 32'h1, rdata, err);
    if (!err) begin
      $error("window: status write answered OKAY");
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    sent = 0;
    win_req = '0;
    an_cfg = '0;
    an_cfg.max_len = 14'(FRAME_MAX);
    mii_data = {WORD_BYTES{CC_IDLE}};
    mii_ctrl = '1;
    rst_n = 1'b0;
    path_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    path_rst_n = 1'b1;
    idle_cycles(4);

    test_window();
    test_line_rate();
    foreach (MATCH_OFFSETS[index]) test_match(MATCH_OFFSETS[index]);
    test_wrap_trigger(0);
    test_wrap_trigger(40);
    test_wrap();
    test_short();
    test_deep_pre();
    test_stop();
    test_rearm();
    test_reset();
    test_runt_second(0);
    test_runt_second(5);
    test_runt_burst(28);
    test_runt_burst(44);

    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL, %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("RESULT: FAIL, watchdog");
    $finish;
  end

endmodule
