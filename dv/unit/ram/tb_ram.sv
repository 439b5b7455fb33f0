// Random reads and writes on the RAM wrappers, checked against an array model.
module tb_ram_lane #(
    parameter int WIDTH      = 32,
    parameter int DEPTH      = 64,
    parameter int OPS        = 20000,
    parameter bit EARLY_ADDR = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              rst_n;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              p_en;
  logic              p_we;
  logic [ADDR_W-1:0] p_addr;
  logic [ WIDTH-1:0] p_wdata;
  logic [ WIDTH-1:0] p_rdata;

  // ACCESS CYCLE
  // With early addresses the RAM gets the read enable and both addresses as
  // drawn, and the write enable and data a cycle later, when the access
  // happens. The model and the checks follow the access.
  logic              access_we;
  logic [ADDR_W-1:0] access_waddr;
  logic [ WIDTH-1:0] access_wdata;
  logic              access_re;
  logic [ADDR_W-1:0] access_raddr;
  logic              we_r = 1'b0;
  logic [ADDR_W-1:0] waddr_r;
  logic [ WIDTH-1:0] wdata_r;
  logic              re_r = 1'b0;
  logic [ADDR_W-1:0] raddr_r;

  always @(posedge clk) begin
    we_r    <= we;
    waddr_r <= waddr;
    wdata_r <= wdata;
    re_r    <= re;
    raddr_r <= raddr;
  end

  assign access_we    = EARLY_ADDR ? we_r : we;
  assign access_waddr = EARLY_ADDR ? waddr_r : waddr;
  assign access_wdata = EARLY_ADDR ? wdata_r : wdata;
  assign access_re    = EARLY_ADDR ? re_r : re;
  assign access_raddr = EARLY_ADDR ? raddr_r : raddr;

  vt_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .EARLY_ADDR(EARLY_ADDR)
  ) u_1r1w (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_we   (access_we),
      .i_waddr(waddr),
      .i_wdata(access_wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  vt_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_1p (
      .i_clk  (clk),
      .i_en   (p_en),
      .i_we   (p_we),
      .i_addr (p_addr),
      .i_wdata(p_wdata),
      .o_rdata(p_rdata)
  );

  logic [WIDTH-1:0] model       [DEPTH];
  logic [WIDTH-1:0] p_model     [DEPTH];
  logic             read_due;
  logic [WIDTH-1:0] read_want;
  logic             p_read_due;
  logic [WIDTH-1:0] p_read_want;
  int               collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int index = 0; index < WIDTH; index += 32) word[index+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // Pick from a few hot addresses often, so reads and writes meet.
  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom % 4 == 0) return ADDR_W'($urandom % 4);
    return ADDR_W'($urandom % DEPTH);
  endfunction

  // CHECK
  always @(posedge clk) begin
    if (read_due && !$isunknown(read_want) && rdata !== read_want) begin
      errors++;
      $error("%m: 1r1w read %h, expected %h", rdata, read_want);
    end
    if (p_read_due && p_rdata !== p_read_want) begin
      errors++;
      $error("%m: 1p read %h, expected %h", p_rdata, p_read_want);
    end
    read_due <= access_re;
    read_want <= model[access_raddr];
    p_read_due <= p_en && !p_we;
    p_read_want <= p_model[p_addr];
    if (access_re && access_we && access_raddr == access_waddr) collisions++;
    if (access_we) model[access_waddr] <= access_wdata;
    if (p_en && p_we) p_model[p_addr] <= p_wdata;
  end

`ifdef VT_ASAP7_MACROS
  // BANK CONFLICTS
  // The macro form puts the read and the write on two one-port banks. A read
  // and a write on one bank in one cycle lose the read, which the data check
  // only sees when the lost word is read back, so flag the conflict itself.
  if ((WIDTH * DEPTH > 4096) && EARLY_ADDR) begin : g_banks_early
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      always @(posedge clk) begin
        if (u_1r1w.g_lvt.g_pins_early.g_bank[bank].read_here &&
            u_1r1w.g_lvt.g_pins_early.g_bank[bank].write_here) begin
          errors++;
          $error("%m: read and write on bank %0d in one cycle", bank);
        end
      end
    end
  end else if (WIDTH * DEPTH > 4096) begin : g_banks
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      always @(posedge clk) begin
        if (u_1r1w.g_lvt.g_pins_now.g_bank[bank].read_here &&
            u_1r1w.g_lvt.g_pins_now.g_bank[bank].write_here) begin
          errors++;
          $error("%m: read and write on bank %0d in one cycle", bank);
        end
      end
    end
  end
`endif

  // STIMULUS
  initial begin
    done = 1'b0;
    errors = 0;
    collisions = 0;
    read_due = 1'b0;
    p_read_due = 1'b0;
    we = 1'b0;
    re = 1'b0;
    p_en = 1'b0;
    p_we = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // After reset, a write meets a read of an address that was never written.
    // The written word must read back.
    @(negedge clk);
    we = 1'b1;
    waddr = ADDR_W'(1);
    wdata = random_word();
    re = 1'b1;
    raddr = ADDR_W'(0);
    @(negedge clk);
    we = 1'b0;
    raddr = ADDR_W'(1);
    @(negedge clk);
    re = 1'b0;
    if (EARLY_ADDR) begin
      @(negedge clk);
    end
    if (rdata !== model[1]) begin
      errors++;
      $error("%m: word written beside a read of an unwritten address reads %h, expected %h", rdata,
             model[1]);
    end

    // Every address is written once, because the RAM words have no reset.
    for (int addr = 0; addr < DEPTH; addr++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(addr);
      wdata = random_word();
      p_en = 1'b1;
      p_we = 1'b1;
      p_addr = ADDR_W'(addr);
      p_wdata = random_word();
    end

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      we = ($urandom % 100) < 60;
      waddr = random_addr();
      wdata = random_word();
      re = ($urandom % 100) < 70;
      raddr = ($urandom % 3 == 0) ? waddr : random_addr();
      p_en = ($urandom % 100) < 80;
      p_we = ($urandom % 2) == 0;
      p_addr = random_addr();
      p_wdata = random_word();
    end

    @(negedge clk);
    we   = 1'b0;
    re   = 1'b0;
    p_en = 1'b0;
    repeat (3) @(negedge clk);
    if (collisions < OPS / 20) begin
      errors++;
      $error("%m: only %0d read-write collisions", collisions);
    end
    $display("%m: %0dx%0d, %0d operations, %0d collisions, %0d errors", DEPTH, WIDTH, OPS,
             collisions, errors);
    done = 1'b1;
  end

endmodule

module tb_ram;

  logic clk;
  logic done  [5];
  int   errors[5];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tb_ram_lane #(
      .WIDTH(72),
      .DEPTH(1024)
  ) u_lane_wide (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_lane #(
      .WIDTH(40),
      .DEPTH(300)
  ) u_lane_odd (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_lane #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_lane_small (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // The analyzers' state RAM shape, with the addresses a cycle early
  tb_ram_lane #(
      .WIDTH     (72),
      .DEPTH     (1024),
      .EARLY_ADDR(1'b1)
  ) u_lane_early (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_lane #(
      .WIDTH     (32),
      .DEPTH     (64),
      .EARLY_ADDR(1'b1)
  ) u_lane_early_small (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    if (errors[0] + errors[1] + errors[2] + errors[3] + errors[4] != 0) $fatal(1, "tb_ram FAILED");
`ifdef VT_ASAP7_MACROS
    $display("tb_ram PASSED (macro form)");
`else
    $display("tb_ram PASSED (behavioural form)");
`endif
    $display("RESULT: PASS");
    $finish;
  end

endmodule
