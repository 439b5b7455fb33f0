// Analyzer RAM with one read and one write port, addressed a cycle ahead.
module vt_an_ram #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,       // clears the live-value table only
    // next cycle's read and the write that may come with it
    input  logic              i_read_next,
    input  logic [ADDR_W-1:0] i_raddr_next,
    input  logic              i_write_next,
    input  logic [ADDR_W-1:0] i_waddr_next,
    // this cycle's write, announced a cycle ago
    input  logic              i_we,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);
  // A read and a write of one address in one cycle return the old data.
`ifdef VT_ASAP7_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic              read_r;
  logic [ADDR_W-1:0] waddr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_read_next;
    end
  end

  always_ff @(posedge i_clk) begin
    waddr_r <= i_waddr_next;
  end

  generate
    if (USE_MACRO) begin : g_lvt
      // Two full-depth one-port banks and a live-value table, as in the
      // generic wrapper, with the table looked up a cycle ahead. Each bank
      // then takes its address and read enable from flip-flops of its own,
      // because the table lookup and the bank choice are too slow to drive
      // every macro pin in the cycle of the access.
      logic              live         [DEPTH];
      logic              live_rst_n_r;
      logic              last_we_r;
      logic [ADDR_W-1:0] last_waddr_r;
      logic              last_bank_r;
      logic              read_bank;
      logic              read_bank_r;
      logic              write_bank_r;
      logic              data_bank_r;
      logic              bank_read_r  [    2];
      logic [ADDR_W-1:0] bank_addr_r  [    2];
      logic [ WIDTH-1:0] bank_rdata   [    2];

      // BANK CHOICE FOR THE NEXT CYCLE
      // The table holds the writes up to two cycles back. The write of this
      // cycle and the one before are taken from their own registers.
      always_comb begin
        if (i_we && (waddr_r == i_raddr_next)) begin
          read_bank = write_bank_r;
        end else if (last_we_r && (last_waddr_r == i_raddr_next)) begin
          read_bank = last_bank_r;
        end else begin
          read_bank = live[i_raddr_next];
        end
      end

      always_ff @(posedge i_clk) begin
        live_rst_n_r <= i_rst_n;
      end

      always_ff @(posedge i_clk) begin
        if (!live_rst_n_r) begin
          for (int address = 0; address < DEPTH; address++) begin
            live[address] <= 1'b0;
          end
        end else if (last_we_r) begin
          live[last_waddr_r] <= last_bank_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          last_we_r    <= 1'b0;
          read_bank_r  <= 1'b0;
          write_bank_r <= 1'b0;
          data_bank_r  <= 1'b0;
          bank_read_r  <= '{default: 1'b0};
        end else begin
          last_we_r    <= i_we;
          read_bank_r  <= read_bank;
          write_bank_r <= i_read_next ? !read_bank : 1'b0;
          if (read_r) begin
            data_bank_r <= read_bank_r;
          end
          for (int bank = 0; bank < 2; bank++) begin
            bank_read_r[bank] <= i_read_next && (read_bank == 1'(bank));
          end
        end
      end

      always_ff @(posedge i_clk) begin
        last_waddr_r <= waddr_r;
        last_bank_r  <= write_bank_r;
        for (int bank = 0; bank < 2; bank++) begin
          if (i_write_next && ((i_read_next ? !read_bank : 1'b0) == 1'(bank))) begin
            bank_addr_r[bank] <= i_waddr_next;
          end else begin
            bank_addr_r[bank] <= i_raddr_next;
          end
        end
      end

      // BANKS
      for (genvar bank = 0; bank < 2; bank++) begin : g_bank
        logic write_here;

        assign write_here = i_we && (write_bank_r == 1'(bank));

        vt_ram_1p #(
            .WIDTH(WIDTH),
            .DEPTH(DEPTH)
        ) u_bank (
            .i_clk  (i_clk),
            .i_en   (bank_read_r[bank] || write_here),
            .i_we   (write_here),
            .i_addr (bank_addr_r[bank]),
            .i_wdata(i_wdata),
            .o_rdata(bank_rdata[bank])
        );
      end

      assign o_rdata = bank_rdata[data_bank_r];

      // ASSERTIONS
`ifndef SYNTHESIS
      assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> (read_bank_r != write_bank_r))
      else $error("vt_an_ram: read and write on one bank");
`endif
    end else begin : g_flops
      // verilator lint_off UNUSEDSIGNAL
      logic              unused_write_next;  // flop arrays need no bank choice
      // verilator lint_on UNUSEDSIGNAL
      logic [ADDR_W-1:0] raddr_r;
      logic [ WIDTH-1:0] mem                                                   [DEPTH];

      assign unused_write_next = i_write_next;

      always_ff @(posedge i_clk) begin
        raddr_r <= i_raddr_next;
        if (i_we) begin
          mem[waddr_r] <= i_wdata;
        end
        if (read_r) begin
          o_rdata <= mem[raddr_r];
        end
      end
    end
  endgenerate

  // ASSERTIONS
`ifndef SYNTHESIS
  logic write_next_r;

  always_ff @(posedge i_clk) begin
    write_next_r <= i_write_next;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_read_next, i_write_next, i_we}
  ))
  else $error("vt_an_ram: unknown enable");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> write_next_r)
  else $error("vt_an_ram: write not announced a cycle ahead");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_next |-> (int'(i_raddr_next) < DEPTH) && !$isunknown(
      i_raddr_next
  ))
  else $error("vt_an_ram: bad read address");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_next |-> (int'(i_waddr_next) < DEPTH) && !$isunknown(
      i_waddr_next
  ))
  else $error("vt_an_ram: bad write address");
`endif

endmodule
