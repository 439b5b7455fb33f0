// Testbench of the sequence analyzer and the latency unit side by side.
module tb_analyzer;
  import vt_pkg::*;
  import analyzer_model_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int READ_TIMEOUT = 2_000;
  localparam int SEQ_WORDS = 16;
  localparam int LAT_FIRST_WORD = 16;
  localparam int BIN_FIRST_WORD = 32;  // words 32 to 63 stand for the histogram window
  localparam int ALL_WORDS = 64;

  // TRAFFIC SHAPES
  typedef enum int {
    SHAPE_SINGLE,
    SHAPE_FEW,
    SHAPE_MANY
  } shape_e;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic rec_valid;
  rx_rec_t rec;
  an_cfg_t cfg;
  an_edges_t edges;
  logic state_clear;
  logic cnt_clear;
  logic snapshot;
  win_req_t seq_req;
  win_rsp_t seq_rsp;
  win_req_t lat_req;
  win_rsp_t lat_rsp;
  seq_verdict_t verdict;

  vt_seq_an u_seq_an (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rec_valid  (rec_valid),
      .i_rec        (rec),
      .i_cfg        (cfg),
      .i_state_clear(state_clear),
      .i_cnt_clear  (cnt_clear),
      .i_snapshot   (snapshot),
      .i_win_req    (seq_req),
      .o_win_rsp    (seq_rsp),
      .o_verdict    (verdict)
  );

  vt_lat u_lat (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rec_valid  (rec_valid),
      .i_rec        (rec),
      .i_edges      (edges),
      .i_state_clear(state_clear),
      .i_cnt_clear  (cnt_clear),
      .i_snapshot   (snapshot),
      .i_win_req    (lat_req),
      .o_win_rsp    (lat_rsp)
  );

  // TESTBENCH STATE
  seq_model seq_ref;
  lat_model lat_ref;
  seq_model seq_snap;  // the models as of the last snapshot
  lat_model lat_snap;
  bit snap_request;
  bit edges_request;  // new edges in the next driven cycle
  logic [31:0] edges_next[15];
  int snapshots;
  seq_source seqs;
  stamp_source stamps;
  verdict_t expected_verdicts[$];

  longint unsigned cycle;
  int errors;
  int records_driven;
  int verdicts_seen;
  int reads_done;
  int reads_active;
  int quiet[RX_STREAMS];
  bit touched[RX_STREAMS];
  bit reader_enable;
  bit rst_drive;
  int class_seen[8];

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // VERDICT MONITOR
  always @(posedge clk) begin
    verdict_t want;
    if (rst_n !== 1'b1) begin
      // Outputs before the first reset edge are not defined.
    end else if (verdict.valid === 1'b1) begin
      verdicts_seen++;
      class_seen[verdict.cls]++;
      if (expected_verdicts.size() == 0) begin
        errors++;
        $error("verdict without a record: stream %0d class %0d", verdict.stream, verdict.cls);
      end else begin
        want = expected_verdicts.pop_front();
        if (verdict.stream !== want.stream || verdict.cls !== want.cls ||
            verdict.lost_added !== want.lost_added) begin
          errors++;
          $error(
              "verdict mismatch: stream %0d class %0d lost %0d, expected stream %0d class %0d lost %0d",
              verdict.stream, verdict.cls, verdict.lost_added, want.stream, want.cls,
              want.lost_added);
        end
      end
    end else if (verdict.valid !== 1'b0) begin
      errors++;
      $error("verdict valid unknown");
    end
  end

  // DRIVER
  // One call is one cycle. The models take a snapshot of the cycle first,
  // then its record, then its clears, which is the order the units must keep.
  // With a snapshot in the cycle the clears come before the record.
  task automatic drive(input bit valid, input rx_rec_t value, input bit state_clr,
                       input bit count_clr);
    @(posedge clk);
    drive_now(valid, value, state_clr, count_clr);
  endtask

  task automatic drive_now(input bit valid, input rx_rec_t value, input bit state_clr,
                           input bit count_clr);
    bit cut;
    rec_valid <= valid;
    rec <= value;
    state_clear <= state_clr;
    cnt_clear <= count_clr;
    snapshot <= snap_request;
    // Records of the cycle in which new edges appear are binned with them.
    if (edges_request) begin
      for (int i = 0; i < 15; i++) begin
        edges[i] <= edges_next[i];
        lat_ref.edges[i] = edges_next[i];
      end
      edges_request = 1'b0;
    end
    if (!rst_drive) begin
      snap_request = 1'b0;
      return;
    end
    // A snapshot written with a clear puts the record of its cycle after both.
    cut = snap_request;
    if (snap_request) begin
      seq_snap = new seq_ref;
      lat_snap = new lat_ref;
      snapshots++;
      snap_request = 1'b0;
    end
    if (cut) apply_clears(state_clr, count_clr);
    if (valid) begin
      records_driven++;
      expected_verdicts.push_back(seq_ref.record(value));
      lat_ref.record(value);
      if (value.sig_ok && int'(value.stream) < RX_STREAMS) begin
        touched[value.stream[RX_SID_W-1:0]] = 1'b1;
      end
    end
    if (!cut) apply_clears(state_clr, count_clr);
  endtask

  function automatic void apply_clears(input bit state_clr, input bit count_clr);
    if (state_clr) begin
      seq_ref.state_clear();
      lat_ref.state_clear();
    end
    if (count_clr) begin
      seq_ref.count_clear();
      lat_ref.count_clear();
    end
  endfunction

  task automatic idle(input int cycles);
    rx_rec_t none;
    none = '0;
    repeat (cycles) drive(1'b0, none, 1'b0, 1'b0);
  endtask

  function automatic rx_rec_t make_record(input int stream, input logic [SEQ_W-1:0] seq);
    rx_rec_t value;
    ts_t tx;
    rx_ts_t rx;
    value = '0;
    stamps.make(tx, rx);
    value.len = LEN_W'($urandom_range(64, 1518));
    value.gap = 16'($urandom_range(8, 200));
    value.sig_ok = 1'b1;
    value.stream = SIG_SID_W'(stream);
    value.seq = seq;
    value.tx_ts = tx;
    value.rx_ts = rx;
    return value;
  endfunction

  // A tracked record whose latency is delay_ns nanoseconds and frac
  // 256ths, with the transmit time anywhere in a second.
  function automatic rx_rec_t make_delay_record(input int stream, input logic [SEQ_W-1:0] seq,
                                                input longint delay_ns, input logic [7:0] frac);
    rx_rec_t value;
    longint  total;
    value = make_record(stream, seq);
    value.tx_ts.sec = 32'd2000;
    value.tx_ts.ns = $urandom_range(0, 999_999_999);
    total = longint'(value.tx_ts.ns) + delay_ns;
    value.rx_ts.sec = value.tx_ts.sec + SEC_W'(total / NS_PER_SECOND);
    value.rx_ts.ns = NS_W'(total % NS_PER_SECOND);
    value.rx_ts.frac = frac;
    return value;
  endfunction

  // New edges, taken by the unit and the model while no record is in flight.
  task automatic set_edges(input logic [31:0] values[15]);
    drain();
    for (int i = 0; i < 15; i++) begin
      edges[i] <= values[i];
      lat_ref.edges[i] = values[i];
    end
    idle(1);
  endtask

  task automatic random_edges();
    logic [31:0] values[15];
    foreach (values[i]) begin
      int unsigned choice = $urandom_range(0, 5);
      case (choice)
        0: values[i] = $urandom_range(0, 1_000);
        1, 2, 3: values[i] = $urandom_range(100, 20_000);
        4: values[i] = $urandom_range(20_000, 3_000_000);
        default: values[i] = $urandom;
      endcase
    end
    values.sort();
    set_edges(values);
  endtask

  // Edges switched between two sets every few cycles under back-to-back
  // records of a few streams, with latencies around both sets.
  task automatic edge_switch_cases();
    logic [31:0] sets[2][15];
    rx_rec_t value;
    for (int i = 0; i < 15; i++) begin
      sets[0][i] = 140 + 22 * i;
      sets[1][i] = 300 + 7 * i;
    end
    for (int n = 0; n < 2000; n++) begin
      int stream;
      if (n % 5 == 0) begin
        edges_next = sets[(n/5)%2];
        edges_request = 1'b1;
      end
      stream = 320 + $urandom_range(0, 3);
      value = make_delay_record(stream, seqs.next(stream), longint'($urandom_range(100, 500)),
                                8'($urandom));
      drive(1'b1, value, 1'b0, 1'b0);
    end
    drain();
    for (int stream = 320; stream < 324; stream++) check_stream(stream);
  endtask

  // Latencies just below, on and just above every edge, for one stream
  // back to back and for one stream per edge.
  task automatic edge_cases();
    logic [31:0] values[15];
    rx_rec_t none;
    none = '0;
    values[0] = 0;
    for (int i = 1; i < 15; i++) values[i] = values[i-1] + $urandom_range(1, 3000);
    values[7] = values[6];  // two equal edges leave bin 7 empty
    set_edges(values);
    for (int i = 0; i < 15; i++) begin
      for (int side = 0; side < 3; side++) begin
        longint delay;
        logic [7:0] frac;
        delay = longint'(values[i]) + ((side == 2) ? 1 : 0);
        frac  = 8'd0;
        if (side == 0) begin
          delay = delay - 1;
          frac  = 8'hFF;
        end
        if (delay >= 0) begin
          drive(1'b1, make_delay_record(60, seqs.next(60), delay, frac), 1'b0, 1'b0);
          drive(1'b1, make_delay_record(61 + i, seqs.next(61 + i), delay, frac), 1'b0, 1'b0);
        end
      end
      // The last nanosecond before the edge, with every fraction set, is
      // still below it.
      drive(1'b1, make_delay_record(60, seqs.next(60), longint'(values[i]), 8'h00), 1'b0, 1'b0);
    end
    drive(1'b0, none, 1'b0, 1'b0);
    drain();
    check_stream(60);
    for (int i = 0; i < 15; i++) check_stream(61 + i);
  endtask

  // HOST WINDOW
  // Places a request on a window in the current cycle, without waiting for
  // a clock edge.
  task automatic window_request(input bit lat_unit, input int stream, input int word,
                                input bit write);
    win_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.we = write;
    request.addr = {3'((word >= BIN_FIRST_WORD) ? 1 : 0), 10'(stream), 5'(word), 2'd0};
    request.wdata = 32'hDEAD_BEEF;
    if (lat_unit) lat_req <= request;
    else seq_req <= request;
  endtask

  task automatic window_answer(input bit lat_unit, input int stream, input int word,
                               output logic [31:0] data, output bit err);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > READ_TIMEOUT) begin
        $fatal(1, "window read of stream %0d word %0d not answered", stream, word);
      end
    end while (!(lat_unit ? lat_rsp.ack : seq_rsp.ack));
    data = lat_unit ? lat_rsp.rdata : seq_rsp.rdata;
    err  = lat_unit ? lat_rsp.err : seq_rsp.err;
    if (lat_unit) lat_req <= '0;
    else seq_req <= '0;
  endtask

  task automatic window_read(input bit lat_unit, input int stream, input int word, input bit write,
                             output logic [31:0] data, output bit err);
    @(posedge clk);
    window_request(lat_unit, stream, word, write);
    window_answer(lat_unit, stream, word, data, err);
  endtask

  task automatic expect_answer(input bit lat_unit, input int stream, input int word,
                               input logic [31:0] want);
    logic [31:0] data;
    bit err;
    window_answer(lat_unit, stream, word, data, err);
    reads_done++;
    if (err || data !== want) begin
      errors++;
      $error("stream %0d word %0d read %h (err %0d), expected %h", stream, word, data, err, want);
    end
  endtask

  // Reads one word of a stream that gets no records meanwhile, and compares
  // it with the model when the answer arrives.
  task automatic check_word(input int stream, input int word);
    logic [31:0] data;
    logic [31:0] want;
    bit err;
    bit lat_unit;
    lat_unit = (word >= LAT_FIRST_WORD);
    reads_active++;
    window_read(lat_unit, stream, word, 1'b0, data, err);
    want = expected_word(stream, word);
    reads_done++;
    if (err || data !== want) begin
      errors++;
      $error("stream %0d word %0d read %h (err %0d), expected %h", stream, word, data, err, want);
    end
    reads_active--;
  endtask

  // Reads return the last snapshot. X of a stream without a record since
  // its state clear follows the first sequence in force at the read.
  function automatic logic [31:0] expected_word(input int stream, input int word);
    seq_snap.first_seq = seq_ref.first_seq;
    if (word >= BIN_FIRST_WORD) return lat_snap.read_bin_word(stream, word - BIN_FIRST_WORD);
    if (word >= LAT_FIRST_WORD) return lat_snap.read_word(stream, word);
    return seq_snap.read_word(stream, word);
  endfunction

  // Snapshot in the next cycle
  task automatic take_snapshot();
    rx_rec_t none;
    none = '0;
    snap_request = 1'b1;
    drive(1'b0, none, 1'b0, 1'b0);
    drive(1'b0, none, 1'b0, 1'b0);
  endtask

  task automatic check_stream(input int stream);
    take_snapshot();
    check_saved_stream(stream);
  endtask

  // Every word of a stream from the snapshot already taken
  task automatic check_saved_stream(input int stream);
    fork
      begin
        for (int word = 0; word < SEQ_WORDS; word++) check_word(stream, word);
      end
      begin
        for (int word = LAT_FIRST_WORD; word < ALL_WORDS; word++) check_word(stream, word);
      end
    join
  endtask

  task automatic expect_word(input int stream, input int word, input logic [31:0] want);
    logic [31:0] data;
    bit err;
    take_snapshot();
    window_read(word >= LAT_FIRST_WORD, stream, word, 1'b0, data, err);
    reads_done++;
    if (err || data !== want) begin
      errors++;
      $error("directed: stream %0d word %0d read %h, expected %h", stream, word, data, want);
    end
  endtask

  // Background reads of random words of touched streams during traffic.
  initial begin
    reader_enable = 1'b0;
    forever begin
      @(posedge clk);
      if (reader_enable) begin
        int stream;
        stream = ($urandom_range(0, 1) != 0) ? $urandom_range(0, 15) :
            $urandom_range(0, RX_STREAMS - 1);
        check_word(stream, $urandom_range(0, ALL_WORDS - 1));
      end
    end
  end

  // TRAFFIC
  function automatic int pick_stream(input shape_e shape, input int base, input int width);
    int stream;
    for (int attempt = 0; attempt < 8; attempt++) begin
      case (shape)
        SHAPE_SINGLE: stream = base;
        SHAPE_FEW: stream = base + $urandom_range(0, width - 1);
        default: stream = $urandom_range(0, RX_STREAMS - 1);
      endcase
      if (quiet[stream] == 0) return stream;
    end
    return -1;
  endfunction

  // Random traffic. density is the percent of cycles with a record, clear_rate
  // the chance per thousand cycles of each clear.
  task automatic traffic(input int cycles, input shape_e shape, input int base, input int width,
                         input int density, input int clear_rate, input int every);
    rx_rec_t value;
    int stream;
    bit valid;
    bit state_clr;
    bit count_clr;
    for (int n = 0; n < cycles; n++) begin
      value  = '0;
      valid  = ($urandom_range(1, 100) <= density) && (n % every == 0);
      stream = pick_stream(shape, base, width);
      if (stream < 0) valid = 1'b0;
      if (valid) begin
        int unsigned kind;
        kind = $urandom_range(0, 99);
        if (kind < 3) begin
          value = make_record(stream, 32'($urandom));
          value.sig_ok = 1'b0;
        end else if (kind < 6) begin
          value = make_record(RX_STREAMS + $urandom_range(0, 64511), 32'($urandom));
        end else begin
          value = make_record(stream, seqs.next(stream));
        end
      end
      state_clr = 1'b0;
      count_clr = 1'b0;
      if (reads_active == 0) begin
        state_clr = ($urandom_range(0, 999) < clear_rate / 2);
        count_clr = ($urandom_range(0, 999) < clear_rate);
        snap_request = ($urandom_range(0, 999) < 5);
      end
      drive(valid, value, state_clr, count_clr);
      if (state_clr) seqs.restart(cfg.first_seq);
    end
  endtask

  task automatic drain();
    idle(12);
    while (reads_active != 0) idle(1);
    idle(4);
  endtask

  task automatic apply_reset(input int cycles);
    rx_rec_t none;
    none = '0;
    @(posedge clk);
    rst_drive = 1'b0;
    rst_n <= 1'b0;
    rec_valid <= 1'b0;
    state_clear <= 1'b0;
    cnt_clear <= 1'b0;
    repeat (cycles) @(posedge clk);
    // Verdicts of records still in the pipeline are lost with the reset.
    expected_verdicts.delete();
    seq_ref.state_clear();
    lat_ref.state_clear();
    seq_snap = new();
    lat_snap = new();
    lat_snap.edges = lat_ref.edges;
    seq_snap.first_seq = seq_ref.first_seq;
    seqs.restart(cfg.first_seq);
    rst_n <= 1'b1;
    rst_drive = 1'b1;
  endtask

  // DIRECTED CASES
  task automatic directed_cases();
    rx_rec_t value;
    stamps.invalid_percent = 0;

    // A swap of sequences 0 and 1 after a state clear
    drive(1'b0, '0, 1'b1, 1'b0);
    drive(1'b1, make_record(5, 1), 1'b0, 1'b0);
    drive(1'b1, make_record(5, 0), 1'b0, 1'b0);
    drive(1'b1, make_record(5, 2), 1'b0, 1'b0);

    // Sequence 0 dropped after a state clear
    drive(1'b1, make_record(6, 1), 1'b0, 1'b0);
    drive(1'b1, make_record(6, 2), 1'b0, 1'b0);

    // Sequences 0 and 1 both dropped
    drive(1'b1, make_record(13, 2), 1'b0, 1'b0);
    drive(1'b1, make_record(13, 3), 1'b0, 1'b0);
    drain();
    expect_word(13, 0, 32'd4);
    expect_word(13, 4, 32'd2);
    expect_word(13, 6, 32'd2);
    expect_word(5, 0, 32'd3);
    expect_word(5, 4, 32'd2);
    expect_word(5, 6, 32'd0);
    expect_word(5, 8, 32'd1);
    expect_word(6, 0, 32'd3);
    expect_word(6, 4, 32'd2);
    expect_word(6, 6, 32'd1);
    expect_word(6, 8, 32'd0);

    // Counter clear in mid-traffic, back to back on one stream
    for (int s = 0; s < 10; s++) drive(1'b1, make_record(7, s), 1'b0, 1'b0);
    drive(1'b1, make_record(7, 10), 1'b0, 1'b1);
    for (int s = 11; s < 15; s++) drive(1'b1, make_record(7, s), 1'b0, 1'b0);
    drain();
    expect_word(7, 0, 32'd15);
    expect_word(7, 3, 32'd4);
    expect_word(7, 4, 32'd4);
    expect_word(7, 6, 32'd0);
    expect_word(7, 16, 32'd4);

    // Frame 101 before 100, a counter clear, then 100: late, and LOST stays 0
    cfg.first_seq = 32'd100;
    seq_ref.first_seq = 32'd100;
    drive(1'b0, '0, 1'b1, 1'b0);
    drive(1'b1, make_record(8, 101), 1'b0, 1'b1);
    drive(1'b1, make_record(8, 100), 1'b0, 1'b0);
    drain();
    expect_word(8, 0, 32'd102);
    expect_word(8, 6, 32'd0);
    expect_word(8, 8, 32'd0);
    expect_word(8, 12, 32'd1);
    expect_word(8, 3, 32'd0);

    // Seconds rollover between the stamps: 0xFFFFFFFF.999999990 to 0.000000015
    value = make_record(9, 32'd100);
    value.tx_ts.sec = 32'hFFFF_FFFF;
    value.tx_ts.ns = 32'd999_999_990;
    value.rx_ts.sec = 32'd0;
    value.rx_ts.ns = 32'd15;
    value.rx_ts.frac = 8'h80;
    drive(1'b1, value, 1'b0, 1'b0);
    drain();
    expect_word(9, 24, 32'h0000_1980);
    expect_word(9, 16, 32'd1);

    // RANGE_ERR saturates, back to back on one stream
    for (int n = 0; n < 65_540; n++) begin
      value = make_record(10, 32'(n + 100));
      value.tx_ts.ns = 32'd1_000_000_000 + 32'(n);
      drive(1'b1, value, 1'b0, 1'b0);
    end
    drain();
    expect_word(10, 17, 32'hFFFF_0000);
    expect_word(10, 16, 32'd0);
    expect_word(10, 4, 32'd65_540);

    // Both clears in one cycle: the counter clear acts after the state clear
    drive(1'b1, make_record(11, 32'd100), 1'b1, 1'b1);
    drive(1'b1, make_record(12, 32'd100), 1'b0, 1'b0);
    drain();
    expect_word(11, 0, 32'd100);
    expect_word(11, 3, 32'd0);
    expect_word(11, 4, 32'd0);
    expect_word(12, 3, 32'd1);
    expect_word(12, 4, 32'd1);
    expect_word(12, 1, 32'hFFFF_FFFF);

    // First sequence changed after a state clear: X takes the value in force
    // when the first record of the stream arrives
    cfg.first_seq = 32'd7;
    seq_ref.first_seq = 32'd7;
    drive(1'b0, '0, 1'b1, 1'b0);
    idle(2);
    cfg.first_seq = 32'd500;
    seq_ref.first_seq = 32'd500;
    drive(1'b1, make_record(14, 32'd500), 1'b0, 1'b0);
    drain();
    expect_word(14, 0, 32'd501);
    expect_word(14, 4, 32'd1);
    expect_word(14, 6, 32'd0);
    expect_word(15, 0, 32'd500);

    // Latency at the top of the range: 2^32 - 1 ns and 255/256 is valid,
    // 2^32 ns is not, and a borrow can bring a five-second difference back
    value = make_record(16, 32'd600);
    value.tx_ts.sec = 32'd1000;
    value.tx_ts.ns = 32'd0;
    value.rx_ts.sec = 32'd1004;
    value.rx_ts.ns = 32'd294_967_295;
    value.rx_ts.frac = 8'hFF;
    drive(1'b1, value, 1'b0, 1'b0);
    value.seq = 32'd601;
    value.rx_ts.ns = 32'd294_967_296;
    value.rx_ts.frac = 8'h00;
    drive(1'b1, value, 1'b0, 1'b0);
    value.seq = 32'd602;
    value.tx_ts.ns = 32'd999_999_999;
    value.rx_ts.sec = 32'd1005;
    value.rx_ts.ns = 32'd294_967_294;
    value.rx_ts.frac = 8'h01;
    drive(1'b1, value, 1'b0, 1'b0);
    drain();
    expect_word(16, 16, 32'd2);
    expect_word(16, 17, 32'h0001_0000);
    expect_word(16, 18, 32'hFFFF_FF01);
    expect_word(16, 19, 32'h0000_00FF);
    expect_word(16, 20, 32'hFFFF_FFFF);
    expect_word(16, 21, 32'h0000_00FF);
    expect_word(16, 22, 32'hFFFF_FF00);
    expect_word(16, 23, 32'h0000_01FF);
    expect_word(16, 24, 32'hFFFF_FF01);
    expect_word(16, 25, 32'h0000_00FF);
    expect_word(16, 26, 32'h0000_00FE);
    expect_word(16, 28, 32'h0000_00FE);

    // Errors: a write and a word of the other unit
    begin
      logic [31:0] data;
      bit err;
      window_read(1'b0, 3, 2, 1'b1, data, err);
      if (!err) begin
        errors++;
        $error("window write not refused");
      end
      window_read(1'b0, 3, 20, 1'b0, data, err);
      if (!err) begin
        errors++;
        $error("latency word read from the sequence analyzer not refused");
      end
      window_read(1'b1, 3, 4, 1'b0, data, err);
      if (!err) begin
        errors++;
        $error("sequence word read from the latency unit not refused");
      end
    end

    cfg.first_seq = 32'd0;
    seq_ref.first_seq = 32'd0;
    drive(1'b0, '0, 1'b1, 1'b0);
    seqs.restart(32'd0);
    stamps.invalid_percent = 3;
  endtask

  // Every spacing from 1 to 8 cycles between two records of one stream, with
  // clears landing at every point of the pipeline.
  task automatic spacing_cases();
    rx_rec_t none;
    none = '0;
    for (int spacing = 1; spacing <= 8; spacing++) begin
      for (int clear_at = -1; clear_at < 10; clear_at++) begin
        for (int kind = 0; kind < 2; kind++) begin
          for (int n = 0; n < 10; n++) begin
            bit valid;
            valid = (n % spacing == 0);
            drive(valid, valid ? make_record(20, seqs.next(20)) : none, kind == 0 && n == clear_at,
                  kind == 1 && n == clear_at);
            if (kind == 0 && n == clear_at) seqs.restart(cfg.first_seq);
          end
        end
      end
    end
    drain();
    check_stream(20);
  endtask

  // A snapshot with records of one stream, or of two alternating streams, in
  // every stage of both pipelines, and a clear before, with or after it.
  // Stream 302 gets records only after the snapshot. The reads come from the
  // snapshot taken in mid-traffic.
  task automatic snapshot_cases();
    for (int at = 0; at < 12; at++) begin
      for (int clear_at = -1; clear_at < 14; clear_at += 3) begin
        for (int kind = 0; kind < 3; kind++) begin
          for (int n = 0; n < 16; n++) begin
            int stream;
            bit state_clr;
            bit count_clr;
            stream = (n > at && n % 4 == 3) ? 302 : 300 + (n % 2) * (at % 2);
            state_clr = (kind != 1) && (n == clear_at);
            count_clr = (kind != 0) && (n == clear_at);
            snap_request = (n == at);
            drive(1'b1, make_record(stream, seqs.next(stream)), state_clr, count_clr);
            if (state_clr) seqs.restart(cfg.first_seq);
          end
          drain();
          for (int stream = 300; stream < 303; stream++) check_saved_stream(stream);
        end
      end
    end
  endtask

  // Two snapshots with an idle stream between them, then a state clear
  // between two snapshots.
  task automatic idle_stream_cases();
    traffic(200, SHAPE_FEW, 310, 2, 100, 0, 1);
    drain();
    check_stream(311);
    traffic(200, SHAPE_SINGLE, 310, 1, 100, 0, 1);
    drain();
    check_stream(311);
    check_saved_stream(310);
    drive(1'b0, '0, 1'b1, 1'b0);
    seqs.restart(cfg.first_seq);
    check_saved_stream(311);
    check_stream(311);
    traffic(200, SHAPE_SINGLE, 310, 1, 100, 0, 1);
    drive(1'b0, '0, 1'b0, 1'b1);
    check_stream(310);
    check_stream(311);
  endtask

  // A record in every cycle, with snapshots in between, and every record must
  // give its verdict and its update.
  task automatic rate_phase(input int cycles, input shape_e shape, input int base);
    int phase_records;
    int phase_verdicts;
    longint unsigned phase_start;
    longint unsigned phase_cycles;
    phase_records = records_driven;
    phase_verdicts = verdicts_seen;
    phase_start = cycle;
    traffic(cycles, shape, base, (shape == SHAPE_SINGLE) ? 1 : RX_STREAMS, 100, 0, 1);
    phase_cycles  = cycle - phase_start;
    phase_records = records_driven - phase_records;
    drain();
    phase_verdicts = verdicts_seen - phase_verdicts;
    $display("analyzer rate: %0d records in %0d cycles, %0d verdicts", phase_records, phase_cycles,
             phase_verdicts);
    if (longint'(phase_records) != longint'(phase_cycles) || phase_verdicts != phase_records) begin
      errors++;
      $error("analyzer did not take one record per cycle");
    end
  endtask

  // MAIN
  initial begin

    seq_ref = new();
    lat_ref = new();
    seq_snap = new();
    lat_snap = new();
    snap_request = 1'b0;
    edges_request = 1'b0;
    snapshots = 0;
    snapshot = 1'b0;
    seqs = new();
    stamps = new();
    errors = 0;
    records_driven = 0;
    verdicts_seen = 0;
    reads_done = 0;
    reads_active = 0;
    cycle = 0;
    foreach (quiet[s]) quiet[s] = 0;
    foreach (touched[s]) touched[s] = 1'b0;
    foreach (class_seen[c]) class_seen[c] = 0;
    rst_n = 1'b0;
    rst_drive = 1'b0;
    rec_valid = 1'b0;
    rec = '0;
    cfg = '0;
    cfg.max_len = LEN_W'(FRAME_MAX);
    edges = '0;
    state_clear = 1'b0;
    cnt_clear = 1'b0;
    seq_req = '0;
    lat_req = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    rst_drive = 1'b1;

    // A record and a read in the first cycle after reset
    drive(1'b1, make_record(1, 0), 1'b0, 1'b0);
    drain();
    check_stream(1);

    $display("directed cases");
    directed_cases();
    spacing_cases();

    $display("snapshots across the pipelines");
    snapshot_cases();
    idle_stream_cases();

    $display("latencies on every histogram edge");
    edge_cases();
    edge_switch_cases();
    random_edges();

    $display("one stream, back to back");
    rate_phase(3000, SHAPE_SINGLE, 30);
    check_stream(30);

    $display("one stream, every other cycle");
    traffic(3000, SHAPE_SINGLE, 31, 1, 100, 0, 2);
    drain();
    check_stream(31);

    $display("sequence wrap");
    cfg.first_seq = 32'hFFFF_FFF0;
    seq_ref.first_seq = cfg.first_seq;
    drive(1'b0, '0, 1'b1, 1'b0);
    seqs.restart(cfg.first_seq);
    traffic(2000, SHAPE_FEW, 40, 3, 100, 0, 1);
    drain();
    for (int s = 40; s < 43; s++) check_stream(s);
    cfg.first_seq = 32'd0;
    seq_ref.first_seq = 32'd0;
    drive(1'b0, '0, 1'b1, 1'b0);
    seqs.restart(32'd0);

    $display("few streams with clears and reads");
    reader_enable = 1'b1;
    traffic(20000, SHAPE_FEW, 0, 4, 85, 4, 1);
    reader_enable = 1'b0;
    drain();
    for (int s = 0; s < 4; s++) check_stream(s);

    $display("many streams, one record every cycle");
    rate_phase(30000, SHAPE_MANY, 0);
    begin
      int streams_touched;
      streams_touched = 0;
      foreach (touched[s]) streams_touched += int'(touched[s]);
      if (streams_touched != RX_STREAMS) begin
        errors++;
        $error("only %0d streams got records", streams_touched);
      end
    end
    for (int s = 0; s < RX_STREAMS; s += 7) check_stream(s);

    $display("mixed traffic with clears and reads");
    reader_enable = 1'b1;
    traffic(20000, SHAPE_MANY, 0, RX_STREAMS, 90, 3, 1);
    traffic(20000, SHAPE_FEW, 100, 8, 80, 3, 1);
    reader_enable = 1'b0;
    drain();
    for (int s = 100; s < 108; s++) check_stream(s);

    $display("reset in mid-traffic");
    traffic(500, SHAPE_FEW, 200, 2, 100, 0, 1);
    apply_reset(3);
    // A record and a read of each unit in the first cycle after the reset
    drive_now(1'b1, make_record(200, 0), 1'b0, 1'b0);
    quiet[202] = 1;
    window_request(1'b0, 202, 0, 1'b0);
    window_request(1'b1, 202, 24, 1'b0);
    fork
      expect_answer(1'b0, 202, 0, expected_word(202, 0));
      expect_answer(1'b1, 202, 24, expected_word(202, 24));
      idle(1);
    join
    quiet[202] = 0;
    traffic(200, SHAPE_FEW, 200, 2, 100, 0, 1);
    drain();
    check_stream(200);
    check_stream(201);
    check_stream(202);

    $display("final check of every touched stream");
    for (int s = 0; s < RX_STREAMS; s++) begin
      if (touched[s]) check_stream(s);
    end

    if (expected_verdicts.size() != 0) begin
      errors++;
      $error("%0d verdicts missing", expected_verdicts.size());
    end
    $display("records %0d, verdicts %0d, reads %0d, snapshots %0d, cycles %0d", records_driven,
             verdicts_seen, reads_done, snapshots, cycle);
    $display(
        "classes: in order %0d, reordered %0d, duplicate %0d, late %0d, untracked %0d, none %0d",
        class_seen[SEQ_IN_ORDER], class_seen[SEQ_REORDERED], class_seen[SEQ_DUPLICATE],
        class_seen[SEQ_LATE], class_seen[SEQ_UNTRACKED], class_seen[SEQ_NONE]);
    $display("latency samples %0d, range errors %0d", lat_ref.valid_samples, lat_ref.range_errors);
    $write("latency bins hit:");
    foreach (lat_ref.bin_hits[b]) begin
      $write(" %0d", lat_ref.bin_hits[b]);
      if (lat_ref.bin_hits[b] == 0) begin
        errors++;
        $error("latency bin %0d never hit", b);
      end
    end
    $write("\n");
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("RESULT: PASS");
    $finish;
  end

endmodule
