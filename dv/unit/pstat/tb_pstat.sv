// Port counters against a model of the specification: counts, snapshot,
// clear, last-second values and the counter window.
module tb_pstat;
  import vt_pkg::*;

  localparam int CNT_N = 16;
  localparam int LIVE_N = 12;
  localparam int HIST_N = 27;  // transmit sizes, receive sizes, receive gaps
  localparam int CSUM_SKIP_INDEX = 64;
  // verilog_format: off
  localparam int HIST_INDEX[HIST_N] = '{
      16, 17, 18, 19, 20, 21, 22, 23, 24,
      32, 33, 34, 35, 36, 37, 38, 39, 40,
      48, 49, 50, 51, 52, 53, 54, 55, 56
  };
  // verilog_format: on

  // DUT
  logic     clk;
  logic     rst_n;
  tx_evt_t  tx_evt;
  logic     tx_nofit;
  logic     tx_csum_skip;
  logic     stat_valid[STAT_LANES];
  rx_rec_t  stat_rec  [STAT_LANES];
  logic     sec_tick;
  logic     snapshot;
  logic     clear;
  win_req_t win_req;
  win_rsp_t win_rsp;

  vt_pstat u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_tx_evt    (tx_evt),
      .i_tx_nofit  (tx_nofit),
      .i_tx_csum_skip(tx_csum_skip),
      .i_stat_valid(stat_valid),
      .i_stat_rec  (stat_rec),
      .i_sec_tick  (sec_tick),
      .i_snapshot  (snapshot),
      .i_clear     (clear),
      .i_win_req   (win_req),
      .o_win_rsp   (win_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // MODEL
  // Per cycle: a snapshot copies the state before the cycle, then a clear or
  // a tick applies, then the cycle's events are counted.
  longint unsigned live         [LIVE_N];
  longint unsigned second       [     4];
  longint unsigned last_sec     [     4];
  longint unsigned snap         [ CNT_N];
  longint unsigned hist         [HIST_N];
  longint unsigned hist_snap    [HIST_N];
  longint unsigned skip_live;
  longint unsigned skip_snap;
  int unsigned     hist_hits    [HIST_N];
  int              errors;
  int              reads;
  int              snapshots;
  int              carries_seen;
  bit              carry_snap;

  function automatic void model_reset();
    foreach (live[index]) live[index] = 0;
    foreach (second[index]) second[index] = 0;
    foreach (last_sec[index]) last_sec[index] = 0;
    foreach (snap[index]) snap[index] = 0;
    foreach (hist[index]) hist[index] = 0;
    foreach (hist_snap[index]) hist_snap[index] = 0;
    skip_live = 0;
    skip_snap = 0;
  endfunction

  // Bins as the specification lists them
  function automatic int size_bin(input int len, input bit runt, input bit oversize);
    if (runt) return 7;
    if (oversize) return 8;
    if (len == 64) return 0;
    if (len <= 127) return 1;
    if (len <= 255) return 2;
    if (len <= 511) return 3;
    if (len <= 1023) return 4;
    if (len <= 1518) return 5;
    return 6;
  endfunction

  function automatic int gap_bin(input int gap);
    int limit[8] = '{4, 19, 63, 255, 1023, 4095, 16383, 65534};
    foreach (limit[bin]) if (gap <= limit[bin]) return bin;
    return 8;
  endfunction

  function automatic void hist_add(input int index);
    hist[index]++;
    hist_hits[index]++;
  endfunction

  function automatic void model_cycle();
    longint unsigned add[LIVE_N];
    foreach (add[index]) add[index] = 0;

    if (snapshot) begin
      for (int index = 0; index < LIVE_N; index++) snap[index] = live[index];
      for (int index = 0; index < 4; index++) snap[LIVE_N+index] = last_sec[index];
      hist_snap = hist;
      skip_snap = skip_live;
    end
    if (clear) begin
      skip_live = 0;
      foreach (hist[index]) hist[index] = 0;
      foreach (live[index]) live[index] = 0;
      foreach (second[index]) second[index] = 0;
      foreach (last_sec[index]) last_sec[index] = 0;
    end else if (sec_tick) begin
      foreach (second[index]) begin
        last_sec[index] = second[index];
        second[index]   = 0;
      end
    end

    if (tx_evt.valid) begin
      add[0] = 1;
      add[1] = tx_evt.len;
      add[2] = tx_evt.fcs_err;
      hist_add(size_bin(int'(tx_evt.len), tx_evt.len < 64, tx_evt.len > FRAME_MAX));
    end
    add[3] = tx_nofit;
    skip_live += tx_csum_skip;
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      if (stat_valid[lane]) begin
        rx_rec_t rec;
        rec = stat_rec[lane];
        add[4]++;
        add[5] += rec.len;
        add[6] += rec.fcs_err;
        add[7] += rec.runt;
        add[8] += rec.oversize;
        add[9] += rec.code_err;
        if (rec.len >= 64 && !rec.code_err && !rec.fcs_err && !rec.sig_ok) add[10]++;
        if (rec.sig_ok && rec.stream >= 1024) add[11]++;
        hist_add(9 + size_bin(int'(rec.len), rec.runt, rec.oversize));
        hist_add(18 + gap_bin(int'(rec.gap)));
      end
    end
    foreach (live[index]) live[index] += add[index];
    second[0] += add[0];
    second[1] += add[1];
    second[2] += add[4];
    second[3] += add[5];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else model_cycle();
  end

  // STIMULUS
  // Traffic: probability of an event per cycle in percent, and whether
  // lengths are random or the largest.
  int traffic_pct;
  bit traffic_max;

  function automatic rx_rec_t random_rec();
    rx_rec_t rec;
    rec = '0;
    rec.len = traffic_max ? LEN_W'(16383) : LEN_W'($urandom_range(1, 16383));
    rec.runt = (rec.len < 64);
    rec.fcs_err = ($urandom % 8 == 0);
    rec.oversize = ($urandom % 8 == 0);
    rec.code_err = ($urandom % 8 == 0);
    rec.sig_ok = !rec.runt && !rec.fcs_err && !rec.code_err && ($urandom % 4 != 0);
    case ($urandom % 10)
      0: rec.gap = 16'($urandom_range(0, 4));
      1: rec.gap = 16'($urandom_range(5, 19));
      2: rec.gap = 16'(12);
      3: rec.gap = 16'($urandom_range(20, 300));
      4: rec.gap = 16'(65535);
      5: rec.gap = 16'(65534);
      default: rec.gap = 16'($urandom);
    endcase
    if ($urandom % 4 == 0) rec.len = LEN_W'($urandom_range(60, 1600));
    rec.runt = (rec.len < 64);
    case ($urandom % 6)
      0: rec.stream = SIG_SID_W'(RX_STREAMS);
      1: rec.stream = SIG_SID_W'(RX_STREAMS - 1);
      2: rec.stream = SIG_SID_W'($urandom);
      default: rec.stream = SIG_SID_W'($urandom % RX_STREAMS);
    endcase
    return rec;
  endfunction

  always @(negedge clk) begin
    tx_evt.valid = ($urandom % 100) < traffic_pct;
    tx_evt.len   = traffic_max ? LEN_W'(FRAME_MAX) : LEN_W'($urandom_range(FRAME_MIN, FRAME_MAX));
    if (!traffic_max && ($urandom % 2 == 0)) tx_evt.len = LEN_W'($urandom_range(FRAME_MIN, 1600));
    // Lengths the generator never sends, for the runt and oversize bins
    if (!traffic_max && ($urandom % 50 == 0)) tx_evt.len = LEN_W'($urandom_range(1, FRAME_MIN - 1));
    if (!traffic_max && ($urandom % 50 == 0))
      tx_evt.len = LEN_W'($urandom_range(FRAME_MAX + 1, 16383));
    tx_evt.fcs_err = ($urandom % 8 == 0);
    tx_nofit = ($urandom % 100) < traffic_pct / 4;
    tx_csum_skip = tx_evt.valid && (($urandom % 4) == 0);
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      stat_valid[lane] = ($urandom % 100) < traffic_pct;
      stat_rec[lane]   = random_rec();
    end
  end

  // WINDOW
  task automatic win_access(input logic we, input logic [WIN_AW-1:0] addr, output logic err,
                            output logic [31:0] rdata);
    int wait_cycles;
    win_req.valid = 1'b1;
    win_req.we = we;
    win_req.addr = addr;
    win_req.wdata = $urandom;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!win_rsp.ack && wait_cycles < 8);
    if (!win_rsp.ack) begin
      errors++;
      $error("window access at %h not answered", addr);
    end
    err   = win_rsp.err;
    rdata = win_rsp.rdata;
    @(negedge clk);
    win_req = '0;
  endtask

  // Reads every counter of the snapshot and compares it with the model's copy,
  // which is frozen while the reads run, as no snapshot is issued meanwhile.
  task automatic read_all();
    logic        err;
    logic [31:0] low;
    logic [31:0] high;
    for (int index = 0; index < CNT_N; index++) begin
      win_access(1'b0, WIN_AW'(8 * index), err, low);
      win_access(1'b0, WIN_AW'(8 * index + 4), err, high);
      if (err || {high, low} !== snap[index]) begin
        errors++;
        $error("counter %0d reads %h (err %0b), expected %h", index, {high, low}, err, snap[index]);
      end
      if (snap[index] > 64'hFFFF_FFFF) carries_seen++;
      reads++;
    end
    win_access(1'b0, WIN_AW'(8 * CSUM_SKIP_INDEX), err, low);
    win_access(1'b0, WIN_AW'(8 * CSUM_SKIP_INDEX + 4), err, high);
    if (err || {high, low} !== skip_snap) begin
      errors++;
      $error("TX_CSUM_SKIP reads %h (err %0b), expected %h", {high, low}, err, skip_snap);
    end
    reads++;
    for (int bin = 0; bin < HIST_N; bin++) begin
      win_access(1'b0, WIN_AW'(8 * HIST_INDEX[bin]), err, low);
      win_access(1'b0, WIN_AW'(8 * HIST_INDEX[bin] + 4), err, high);
      if (err || {high, low} !== hist_snap[bin]) begin
        errors++;
        $error("histogram index %0d reads %h (err %0b), expected %h", HIST_INDEX[bin], {high, low},
               err, hist_snap[bin]);
      end
      reads++;
    end
  endtask

  task automatic pulse(ref logic strobe);
    strobe = 1'b1;
    @(negedge clk);
    strobe = 1'b0;
  endtask

  task automatic check_errors();
    int          RESERVED[8] = '{25, 31, 41, 47, 57, 63, 65, 127};
    logic        err;
    logic [31:0] rdata;
    win_access(1'b1, WIN_AW'(8), err, rdata);
    if (!err) begin
      errors++;
      $error("write to the counter window accepted");
    end
    foreach (RESERVED[index]) begin
      win_access(1'b0, WIN_AW'(8 * RESERVED[index]), err, rdata);
      if (!err) begin
        errors++;
        $error("read of reserved counter slot %0d accepted", RESERVED[index]);
      end
    end
    win_access(1'b0, WIN_AW'(1024), err, rdata);
    if (!err) begin
      errors++;
      $error("read past the counter window accepted");
    end
    win_access(1'b0, WIN_AW'(2), err, rdata);
    if (!err) begin
      errors++;
      $error("unaligned read accepted");
    end
  endtask

  initial begin
    errors = 0;
    reads = 0;
    snapshots = 0;
    carries_seen = 0;
    carry_snap = 1'b0;
    traffic_pct = 50;
    traffic_max = 1'b0;
    foreach (hist_hits[bin]) hist_hits[bin] = 0;
    rst_n = 1'b0;
    win_req = '0;
    sec_tick = 1'b0;
    snapshot = 1'b0;
    clear = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // A read in the first cycle after reset gives zero.
    read_all();
    check_errors();

    // Random commands under traffic, some in one cycle together
    for (int round = 0; round < 200; round++) begin
      repeat ($urandom_range(1, 60)) @(negedge clk);
      traffic_pct = $urandom % 101;
      case ($urandom % 6)
        0: pulse(sec_tick);
        1: pulse(clear);
        2: begin
          snapshot = 1'b1;
          clear = 1'b1;
          @(negedge clk);
          snapshot = 1'b0;
          clear = 1'b0;
          snapshots++;
        end
        3: begin
          snapshot = 1'b1;
          sec_tick = 1'b1;
          @(negedge clk);
          snapshot = 1'b0;
          sec_tick = 1'b0;
          snapshots++;
        end
        default: begin
          pulse(snapshot);
          snapshots++;
        end
      endcase
      if (round % 10 == 0) pulse(sec_tick);
      if (round % 4 == 0) begin
        pulse(snapshot);
        snapshots++;
        read_all();
      end
      if (round == 100) begin
        // Reset in mid-traffic, then a read at once
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        read_all();
      end
    end

    // Largest lengths on every lane until the byte counters pass 2^32, so the
    // carry into the upper half is exercised.
    traffic_pct = 100;
    traffic_max = 1'b1;
    // One snapshot lands in the cycle where the carry out of the low half of
    // RX_BYTES is still pending.
    pulse(clear);
    pulse(sec_tick);
    for (int cycle = 0; cycle < 140_000; cycle++) begin
      if (!carry_snap && live[5] > 64'hFFFF_FFFF && live[5][31:0] < 32'(2 * STAT_LANES * 16383)) begin
        pulse(snapshot);
        snapshots++;
        carry_snap = 1'b1;
        read_all();
      end else begin
        @(negedge clk);
      end
    end
    pulse(sec_tick);
    repeat (100) @(negedge clk);
    pulse(snapshot);
    snapshots++;
    read_all();

    foreach (hist_hits[bin]) begin
      if (hist_hits[bin] == 0) begin
        errors++;
        $error("histogram index %0d never counted", HIST_INDEX[bin]);
      end
    end
    if (carries_seen < 2 || snapshots < 50 || !carry_snap) begin
      errors++;
      $error("too little seen: %0d counters over 32 bits, %0d snapshots", carries_seen, snapshots);
    end
    $display("tb_pstat: %0d snapshots, %0d counter reads, %0d over 32 bits, %0d errors", snapshots,
             reads, carries_seen, errors);
    if (errors != 0) $fatal(1, "tb_pstat FAILED");
    $display("tb_pstat PASSED");
    $display("RESULT: PASS");
    $finish;
  end

endmodule
