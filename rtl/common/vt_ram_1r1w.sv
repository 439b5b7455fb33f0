// RAM with one read port and one write port.
module vt_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter bit EARLY_ADDR = 1'b0,  // read enable and both addresses a cycle ahead
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,  // clears the live-value table only
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // A read and a write of one address in one cycle return the old data.
  // Callers that need the new value must forward it around the RAM.
  //
  // With EARLY_ADDR set, i_re, i_raddr and i_waddr belong to the access of
  // the next cycle, while i_we and i_wdata stay in the cycle of the write.
  // Read data then follows two cycles after i_re. The macro form uses the
  // spare cycle to look up the bank and register every bank pin.
`ifdef VT_ASAP7_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // ACCESS CYCLE
  logic              access_re;
  logic [ADDR_W-1:0] access_raddr;
  logic [ADDR_W-1:0] access_waddr;

  generate
    if (EARLY_ADDR) begin : g_early
      logic              re_r;
      logic [ADDR_W-1:0] raddr_r;
      logic [ADDR_W-1:0] waddr_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          re_r <= 1'b0;
        end else begin
          re_r <= i_re;
        end
      end

      always_ff @(posedge i_clk) begin
        raddr_r <= i_raddr;
        waddr_r <= i_waddr;
      end

      assign access_re    = re_r;
      assign access_raddr = raddr_r;
      assign access_waddr = waddr_r;
    end else begin : g_now
      assign access_re    = i_re;
      assign access_raddr = i_raddr;
      assign access_waddr = i_waddr;
    end
  endgenerate

  generate
    if (USE_MACRO) begin : g_lvt
      // Two full-depth one-port banks and a live-value table. The read goes to
      // the bank that holds the live value and the write to the other one, so
      // the two never meet on one bank.
      logic              live              [DEPTH];
      logic              read_bank;
      logic              write_bank;
      logic              access_bank;
      logic              access_write_bank;
      logic              read_bank_r;
      logic              last_we_r;
      logic [ADDR_W-1:0] last_waddr_r;
      logic              last_bank_r;
      logic              live_rst_n_r;
      logic [ WIDTH-1:0] bank_rdata        [    2];

      // The live-value table is reset, so the bank choice is always known. An
      // address never written reads bank 0, whose data is undefined like any
      // unwritten word. The table takes each write a cycle late, so that the
      // bank choice, which waits for the read address, does not also drive
      // every entry. A read of the address written in the cycle before takes
      // the bank of that write. The table takes the reset a cycle late, through
      // a register of its own, to keep the reset input off its thousand
      // entries. Its first write comes later still.
      //
      // The bank choice is made on i_raddr. With EARLY_ADDR that is a cycle
      // before the access, so the write of this cycle is looked at too.
      if (EARLY_ADDR) begin : g_look_early
        assign read_bank = (i_we && (access_waddr == i_raddr)) ? access_write_bank :
            (last_we_r && (last_waddr_r == i_raddr)) ? last_bank_r : live[i_raddr];
      end else begin : g_look_now
        assign read_bank = (last_we_r && (last_waddr_r == i_raddr)) ? last_bank_r : live[i_raddr];
      end

      assign write_bank = i_re ? !read_bank : 1'b0;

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
          read_bank_r <= 1'b0;
          last_we_r   <= 1'b0;
        end else begin
          last_we_r <= i_we;
          if (access_re) begin
            read_bank_r <= access_bank;
          end
        end
      end

      always_ff @(posedge i_clk) begin
        last_waddr_r <= access_waddr;
        last_bank_r  <= access_write_bank;
      end

      // BANKS
      if (EARLY_ADDR) begin : g_pins_early
        // Each bank takes its address and read enable from flip-flops of its
        // own, because the table lookup and the bank choice are too slow to
        // drive every macro pin in the cycle of the access.
        logic              access_bank_r;
        logic              access_write_bank_r;
        logic              bank_read_r         [2];
        logic [ADDR_W-1:0] bank_addr_r         [2];

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            access_bank_r <= 1'b0;
            bank_read_r   <= '{default: 1'b0};
          end else begin
            access_bank_r <= read_bank;
            for (int bank = 0; bank < 2; bank++) begin
              bank_read_r[bank] <= i_re && (read_bank == 1'(bank));
            end
          end
        end

        // The write bank is not reset, so that it always names the bank that
        // holds the write address, also for a write in the first cycle after
        // a reset.
        always_ff @(posedge i_clk) begin
          access_write_bank_r <= write_bank;
          for (int bank = 0; bank < 2; bank++) begin
            bank_addr_r[bank] <= (write_bank == 1'(bank)) ? i_waddr : i_raddr;
          end
        end

        assign access_bank       = access_bank_r;
        assign access_write_bank = access_write_bank_r;

        for (genvar bank = 0; bank < 2; bank++) begin : g_bank
          logic read_here;
          logic write_here;

          assign read_here  = bank_read_r[bank];
          assign write_here = i_we && (access_write_bank == 1'(bank));

          vt_ram_1p #(
              .WIDTH(WIDTH),
              .DEPTH(DEPTH)
          ) u_bank (
              .i_clk  (i_clk),
              .i_en   (read_here || write_here),
              .i_we   (write_here),
              .i_addr (bank_addr_r[bank]),
              .i_wdata(i_wdata),
              .o_rdata(bank_rdata[bank])
          );
        end
      end else begin : g_pins_now
        assign access_bank       = read_bank;
        assign access_write_bank = write_bank;

        for (genvar bank = 0; bank < 2; bank++) begin : g_bank
          logic read_here;
          logic write_here;

          assign read_here  = i_re && (read_bank == 1'(bank));
          assign write_here = i_we && (write_bank == 1'(bank));

          vt_ram_1p #(
              .WIDTH(WIDTH),
              .DEPTH(DEPTH)
          ) u_bank (
              .i_clk  (i_clk),
              .i_en   (read_here || write_here),
              .i_we   (write_here),
              .i_addr (write_here ? i_waddr : i_raddr),
              .i_wdata(i_wdata),
              .o_rdata(bank_rdata[bank])
          );
        end
      end

      assign o_rdata = bank_rdata[read_bank_r];

    end else begin : g_flops
      // verilator lint_off UNUSEDSIGNAL
      logic unused_rst_n;  // flop arrays need no reset
      assign unused_rst_n = i_rst_n;
      // verilator lint_on UNUSEDSIGNAL
      logic [WIDTH-1:0] mem[DEPTH];

      always_ff @(posedge i_clk) begin
        if (i_we) begin
          mem[access_waddr] <= i_wdata;
        end
        if (access_re) begin
          o_rdata <= mem[access_raddr];
        end
      end
    end
  endgenerate

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) !$isunknown({i_we, i_re}))
  else $error("vt_ram_1r1w: unknown enable");
  assert property (@(posedge i_clk) i_we |-> (int'(access_waddr) < DEPTH) && !$isunknown(
      access_waddr
  ))
  else $error("vt_ram_1r1w: bad write address");
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH) && !$isunknown(i_raddr))
  else $error("vt_ram_1r1w: bad read address");

  // Macro form: the two ports never meet on one bank, and a read returns the
  // last word written to its address since the reset.
  if (USE_MACRO) begin : g_lvt_check
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
      if (EARLY_ADDR) begin : g_early_check
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            !(g_lvt.g_pins_early.g_bank[bank].read_here &&
              g_lvt.g_pins_early.g_bank[bank].write_here))
        else $error("vt_ram_1r1w: read and write on bank %0d", bank);
      end else begin : g_now_check
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            !(g_lvt.g_pins_now.g_bank[bank].read_here && g_lvt.g_pins_now.g_bank[bank].write_here))
        else $error("vt_ram_1r1w: read and write on bank %0d", bank);
      end
    end

    // The local variables of this sequence are misread by Verilator, which
    // fires on correct traffic, so the property runs in the simulator only.
`ifndef VERILATOR
    // verilog_format: off
    // verilator lint_off SIDEEFFECT
    property p_last_write;
      logic [ADDR_W-1:0] address;
      logic [WIDTH-1:0] data;
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && i_we, address = access_waddr, data = i_wdata)
      ##1 (i_rst_n && !(i_we && (access_waddr == address)))[*0:$]
      ##1 (i_rst_n && access_re && (access_raddr == address)) |=> (o_rdata === data);
    endproperty
    assert property (p_last_write)
    else $error("vt_ram_1r1w: read differs from the last write");
    // verilator lint_on SIDEEFFECT
    // verilog_format: on
`endif
  end
`endif

endmodule
