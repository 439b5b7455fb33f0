// Unit testbench of the skip search units against a model in whole fraction units.
module tb_abs_search;
  import vt_pkg::*;
  import vt_sched_pkg::*;

  localparam int UNITS = 16;
  localparam int FREE_W = $clog2(UNITS + 1);
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int JOBS = 6000;
  localparam longint unsigned NS_UNITS = 64'd1 << FRAC_W;
  localparam bit [127:0] SEC_UNITS = 128'd1_000_000_000 << FRAC_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // DUT
  logic                valid = 1'b0;
  logic [TX_SID_W-1:0] stream = '0;
  tod_t                first = '0;
  tod_t                period = '0;
  tod_t                limit = '0;
  logic [  FREE_W-1:0] free;
  logic                out_valid;
  logic [TX_SID_W-1:0] out_stream;
  tod_t                out_last;
  logic [  SKIP_W-1:0] out_count;
  logic                ack;

  vt_sched_abs_search #(
      .UNITS(UNITS)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_stream(stream),
      .i_first (first),
      .i_period(period),
      .i_limit (limit),
      .o_free  (free),
      .o_valid (out_valid),
      .o_stream(out_stream),
      .o_last  (out_last),
      .o_count (out_count),
      .i_ack   (ack)
  );

  // MODEL
  // Keys are compared within 2^31 s, so the distance is taken modulo 2^32 s.
  function automatic bit [127:0] to_units(input tod_t t);
    return 128'(t.sec) * SEC_UNITS + 128'(t.ns) * NS_UNITS + 128'(t.frac);
  endfunction

  function automatic tod_t from_units(input bit [127:0] u);
    tod_t t;
    bit [127:0] sec = u / SEC_UNITS;
    bit [127:0] rest = u % SEC_UNITS;
    t.sec  = SEC_W'(sec);
    t.ns   = NS_W'(rest / NS_UNITS);
    t.frac = FRAC_W'(rest % NS_UNITS);
    return t;
  endfunction

  typedef struct {
    bit              busy;
    tod_t            last;
    bit [SKIP_W-1:0] count;
    int unsigned     bits;
    int unsigned     quotient_bits;  // of the count less one, at least 1
    longint unsigned start_cycle;
  } job_t;

  job_t jobs[1 << TX_SID_W];
  int unsigned done_jobs = 0;
  int unsigned started_jobs = 0;
  int unsigned saturated = 0;
  int unsigned max_bits = 0;

  function automatic bit [127:0] sub_units(input tod_t t);
    return 128'(t.ns) * NS_UNITS + 128'(t.frac);
  endfunction

  function automatic void expect_job(input int s, input tod_t f, input tod_t p, input tod_t l);
    bit [127:0] distance;
    bit [127:0] count;
    bit [127:0] last;
    distance = 128'(SEC_W'(l.sec - f.sec)) * SEC_UNITS + sub_units(l) - sub_units(f);
    count = (distance + to_units(p) - 1) / to_units(p);
    last = (to_units(f) + (count - 1) * to_units(p)) % (SEC_UNITS << SEC_W);
    jobs[s].last = from_units(last);
    jobs[s].count = (count >= 128'hFFFF_FFFF) ? '1 : SKIP_W'(count);
    jobs[s].bits = 1;
    jobs[s].quotient_bits = 1;
    for (int i = 1; i < 128; i++) if ((count >> i) != 0) jobs[s].bits = i + 1;
    for (int i = 1; i < 128; i++) if (((count - 1) >> i) != 0) jobs[s].quotient_bits = i + 1;
    if (count >= 128'hFFFF_FFFF) saturated++;
    if (jobs[s].bits > max_bits) max_bits = jobs[s].bits;
  endfunction

  // STIMULUS
  // Periods from one fraction unit to days, distances from one unit to
  // nearly 2^31 s, and keys on or next to the limit.
  function automatic tod_t random_tod(input int scale);
    tod_t t;
    t.frac = $urandom();
    t.ns   = $urandom_range(0, 999_999_999);
    t.sec  = $urandom();
    case (scale)
      0: begin
        t.sec  = '0;
        t.ns   = '0;
        t.frac = $urandom_range(1, 16);
      end
      1: begin
        t.sec = '0;
        t.ns  = '0;
      end
      2: begin
        t.sec = '0;
        t.ns  = $urandom_range(0, 2000);
      end
      3: t.sec = '0;
      4: t.sec = $urandom_range(0, 100);
      default: t.sec = t.sec & 32'h3FFF_FFFF;
    endcase
    return t;
  endfunction

  task automatic make_job(output tod_t f, output tod_t p, output tod_t l);
    bit [127:0] back;
    p = random_tod($urandom_range(0, 5));
    if (p == '0) p.frac = 1;
    l = random_tod(6);
    l.sec = $urandom();
    case ($urandom_range(
        0, 5
    ))
      0: back = 1;
      1: back = to_units(p);
      2: back = to_units(p) * $urandom_range(1, 40);
      3: back = to_units(p) * $urandom_range(1, 40) + 1;
      4: back = to_units(random_tod($urandom_range(0, 4))) + 1;
      default: back = to_units(random_tod(5)) + 1;
    endcase
    if (back == 0) back = 1;
    if (back >= (SEC_UNITS << (SEC_W - 1))) back = back % (SEC_UNITS << (SEC_W - 1)) + 1;
    f = from_units((to_units(l) + (SEC_UNITS << SEC_W) - back) % (SEC_UNITS << SEC_W));
  endtask

  // RESULTS
  always @(posedge clk) begin
    int s;
    if (rst_n && out_valid && ack) begin
      s = int'(out_stream);
      if (!jobs[s].busy) begin
        fail($sformatf("result of stream %0d without a job", s));
      end else begin
        if (out_count !== jobs[s].count) begin
          fail($sformatf("stream %0d count %0d expected %0d", s, out_count, jobs[s].count));
        end
        if (out_last !== jobs[s].last) begin
          fail($sformatf(
               "stream %0d last %0d.%09d.%08h expected %0d.%09d.%08h",
               s,
               out_last.sec,
               out_last.ns,
               out_last.frac,
               jobs[s].last.sec,
               jobs[s].last.ns,
               jobs[s].last.frac
               ));
        end
        jobs[s].busy <= 1'b0;
        done_jobs <= done_jobs + 1;
      end
    end
  end

  // The result is taken at once, except for random stalls.
  logic stall_r = 1'b0;

  always_ff @(posedge clk) stall_r <= ($urandom_range(0, 3) == 0);

  assign ack = out_valid && !stall_r;

  // A single search takes 2q + 3 cycles, q bits of the count less one, so at most 2b + 3
  task automatic single_check(input int s);
    tod_t f;
    tod_t p;
    tod_t l;
    longint unsigned t0;
    make_job(f, p, l);
    expect_job(s, f, p, l);
    @(negedge clk);
    valid = 1'b1;
    stream = TX_SID_W'(s);
    first = f;
    period = p;
    limit = l;
    jobs[s].busy = 1'b1;
    jobs[s].start_cycle = cycle;
    t0 = cycle;
    @(negedge clk);
    valid = 1'b0;
    while (!u_dut.unit_done[0]) @(negedge clk);
    if ((cycle - t0 != 2 * jobs[s].quotient_bits + 3) || (cycle - t0 > 2 * jobs[s].bits + 3)) begin
      fail($sformatf("search of a %0d-bit count took %0d cycles", jobs[s].bits, cycle - t0));
    end
    while (jobs[s].busy) @(negedge clk);
  endtask

  initial begin
    tod_t f;
    tod_t p;
    tod_t l;
    int   s;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int i = 0; i < 200; i++) single_check(i % 256);

    // Back to back on every unit, one start a cycle while a unit is free
    while (started_jobs < JOBS) begin
      @(negedge clk);
      valid = 1'b0;
      if (free != '0 && $urandom_range(0, 7) != 0) begin
        s = $urandom_range(0, 255);
        if (!jobs[s].busy) begin
          make_job(f, p, l);
          expect_job(s, f, p, l);
          valid = 1'b1;
          stream = TX_SID_W'(s);
          first = f;
          period = p;
          limit = l;
          jobs[s].busy = 1'b1;
          jobs[s].start_cycle = cycle;
          started_jobs++;
        end
      end
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (500) @(negedge clk);
    foreach (jobs[i]) if (jobs[i].busy) fail($sformatf("stream %0d never finished", i));
    $display("searches %0d, saturated counts %0d, widest count %0d bits", done_jobs, saturated,
             max_bits);
    if (max_bits < 88) fail("no count near the widest");
    if (saturated == 0) fail("no saturated count");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("RESULT: PASS");
    $finish;
  end

endmodule
