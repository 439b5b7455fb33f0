// Random valid and ready on the flop FIFO, with order, count and throughput checks.
module tb_fifo_lane #(
    parameter int DEPTH = 4,
    parameter int OPS   = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int WIDTH = 16;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  vt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
  );

  logic [WIDTH-1:0] model            [$];
  int               pushes;
  int               pops;
  int               full_rate_cycles;
  int               full_seen;

  // SCOREBOARD
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (int'(count) != model.size()) begin
        errors++;
        $error("%m: count %0d, model %0d", count, model.size());
      end
      if (out_valid != (model.size() != 0) || in_ready != (model.size() != DEPTH)) begin
        errors++;
        $error("%m: valid %0b ready %0b with %0d held", out_valid, in_ready, model.size());
      end
      if (model.size() == DEPTH) full_seen++;
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) begin
          errors++;
          $error("%m: popped %h, expected %h", out_data, model[0]);
        end
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end
  end

  // STIMULUS
  // Phases: random, both sides always on (one transfer every cycle once
  // primed), and a reset in mid-traffic with a push in its first free cycle.
  initial begin
    int valid_pct;
    int ready_pct;
    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_rate_cycles = 0;
    full_seen = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int op = 0; op < OPS; op++) begin
      if (op % 1000 == 0) begin
        valid_pct = 10 + $urandom % 90;
        ready_pct = 10 + $urandom % 90;
      end
      if (op % 5000 == 4999) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      in_valid  = ($urandom % 100) < valid_pct;
      in_data   = WIDTH'($urandom);
      out_ready = ($urandom % 100) < ready_pct;
      @(negedge clk);
    end

    in_valid  = 1'b1;
    out_ready = 1'b1;
    repeat (4) @(negedge clk);
    for (int op = 0; op < 200; op++) begin
      in_data = WIDTH'($urandom);
      if (in_ready && out_valid) full_rate_cycles++;
      @(negedge clk);
    end
    if (full_rate_cycles != 200) begin
      errors++;
      $error("%m: only %0d of 200 cycles moved data at full rate", full_rate_cycles);
    end

    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (DEPTH + 2) @(negedge clk);
    if (full_seen == 0 || pops < OPS / 4) begin
      errors++;
      $error("%m: FIFO never filled or too few pops (%0d)", pops);
    end
    $display("%m: depth %0d, %0d pushes, %0d pops, %0d full cycles, %0d errors", DEPTH, pushes,
             pops, full_seen, errors);
    done = 1'b1;
  end

endmodule

module tb_fifo;

  logic clk;
  logic done  [3];
  int   errors[3];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tb_fifo_lane #(
      .DEPTH(4)
  ) u_lane_4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_fifo_lane #(
      .DEPTH(3)
  ) u_lane_3 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_fifo_lane #(
      .DEPTH(16)
  ) u_lane_16 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    wait (done[0] && done[1] && done[2]);
    if (errors[0] + errors[1] + errors[2] != 0) $fatal(1, "tb_fifo FAILED");
    $display("tb_fifo PASSED");
    $display("RESULT: PASS");
    $finish;
  end

endmodule
