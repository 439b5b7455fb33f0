// Formal harness of the 1R1W RAM wrapper on macros: reads return the last write, banks never clash.
module ram_1r1w_check #(
    parameter  int WIDTH      = 65,
    parameter  int DEPTH      = 64,
    parameter  bit EARLY_ADDR = 1'b0,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [ WIDTH-1:0] i_wdata,
    input logic              i_re,
    input logic [ADDR_W-1:0] i_raddr
);

  logic [WIDTH-1:0] o_rdata;

  vt_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .EARLY_ADDR(EARLY_ADDR)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(o_rdata)
  );

  // RESET IN THE FIRST CYCLE, THEN AT ANY TIME
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    // Four addresses and two data bits are enough for every bank case.
    assume ((i_waddr < ADDR_W'(4)) && (i_raddr < ADDR_W'(4)));
    assume (i_wdata[WIDTH-1:2] == '0);
  end

  // ACCESS CYCLE
  // With early addresses the read enable and both addresses lead by a cycle.
  logic              access_re;
  logic [ADDR_W-1:0] access_raddr;
  logic [ADDR_W-1:0] access_waddr;
  logic              re_r;
  logic [ADDR_W-1:0] raddr_r;
  logic [ADDR_W-1:0] waddr_r;

  always_ff @(posedge i_clk) begin
    re_r    <= i_rst_n && i_re;
    raddr_r <= i_raddr;
    waddr_r <= i_waddr;
  end

  assign access_re    = EARLY_ADDR ? re_r : i_re;
  assign access_raddr = EARLY_ADDR ? raddr_r : i_raddr;
  assign access_waddr = EARLY_ADDR ? waddr_r : i_waddr;

  // REFERENCE
  // Words written since the reset, and the one a read is expected to return.
  logic [WIDTH-1:0] model     [DEPTH];
  logic [DEPTH-1:0] written_r;
  logic             check_r;
  logic [WIDTH-1:0] expect_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      model[access_waddr] <= i_wdata;
    end
    expect_r <= model[access_raddr];
    if (!i_rst_n) begin
      written_r <= '0;
      check_r   <= 1'b0;
    end else begin
      check_r <= access_re && written_r[access_raddr];
      if (i_we) begin
        written_r[access_waddr] <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      if (check_r) begin
        assert (o_rdata == expect_r);
      end
    end
  end

  if (EARLY_ADDR) begin : g_early_banks
    always_ff @(posedge i_clk) begin
      if (started_r) begin
        assert (!(u_ram.g_lvt.g_pins_early.g_bank[0].read_here &&
                  u_ram.g_lvt.g_pins_early.g_bank[0].write_here));
        assert (!(u_ram.g_lvt.g_pins_early.g_bank[1].read_here &&
                  u_ram.g_lvt.g_pins_early.g_bank[1].write_here));
      end
    end
  end else begin : g_now_banks
    always_ff @(posedge i_clk) begin
      if (started_r) begin
        assert (!(u_ram.g_lvt.g_pins_now.g_bank[0].read_here &&
                  u_ram.g_lvt.g_pins_now.g_bank[0].write_here));
        assert (!(u_ram.g_lvt.g_pins_now.g_bank[1].read_here &&
                  u_ram.g_lvt.g_pins_now.g_bank[1].write_here));
      end
    end
  end

endmodule
