// RAM with one read port and one write port.
module vt_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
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
`ifdef VT_ASAP7_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_lvt
      // Two full-depth one-port banks and a live-value table. The read goes to
      // the bank that holds the live value and the write to the other one, so
      // the two never meet on one bank.
      logic              live         [DEPTH];
      logic              read_bank;
      logic              write_bank;
      logic              read_bank_r;
      logic              last_we_r;
      logic [ADDR_W-1:0] last_waddr_r;
      logic              last_bank_r;
      logic              live_rst_n_r;
      logic [ WIDTH-1:0] bank_rdata   [    2];

      // The live-value table is reset, so the bank choice is always known. An
      // address never written reads bank 0, whose data is undefined like any
      // unwritten word. The table takes each write a cycle late, so that the
      // bank choice, which waits for the read address, does not also drive
      // every entry. A read of the address written in the cycle before takes
      // the bank of that write. The table takes the reset a cycle late, through
      // a register of its own, to keep the reset input off its thousand
      // entries. Its first write comes later still.
      assign read_bank  = (last_we_r && (last_waddr_r == i_raddr)) ? last_bank_r : live[i_raddr];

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
          if (i_re) begin
            read_bank_r <= read_bank;
          end
        end
      end

      always_ff @(posedge i_clk) begin
        last_waddr_r <= i_waddr;
        last_bank_r  <= write_bank;
      end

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

      assign o_rdata = bank_rdata[read_bank_r];

    end else begin : g_flops
      // verilator lint_off UNUSEDSIGNAL
      logic unused_rst_n;  // flop arrays need no reset
      assign unused_rst_n = i_rst_n;
      // verilator lint_on UNUSEDSIGNAL
      logic [WIDTH-1:0] mem[DEPTH];

      always_ff @(posedge i_clk) begin
        if (i_we) begin
          mem[i_waddr] <= i_wdata;
        end
        if (i_re) begin
          o_rdata <= mem[i_raddr];
        end
      end
    end
  endgenerate

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) !$isunknown({i_we, i_re}))
  else $error("vt_ram_1r1w: unknown enable");
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH) && !$isunknown(i_waddr))
  else $error("vt_ram_1r1w: bad write address");
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH) && !$isunknown(i_raddr))
  else $error("vt_ram_1r1w: bad read address");

  // Macro form: the two ports never meet on one bank, and a read returns the
  // last word written to its address since the reset.
  if (USE_MACRO) begin : g_lvt_check
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(g_lvt.g_bank[bank].read_here && g_lvt.g_bank[bank].write_here))
      else $error("vt_ram_1r1w: read and write on bank %0d", bank);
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
      (i_rst_n && i_we, address = i_waddr, data = i_wdata)
      ##1 (i_rst_n && !(i_we && (i_waddr == address)))[*0:$]
      ##1 (i_rst_n && i_re && (i_raddr == address)) |=> (o_rdata === data);
    endproperty
    assert property (p_last_write)
    else $error("vt_ram_1r1w: read differs from the last write");
    // verilator lint_on SIDEEFFECT
    // verilog_format: on
`endif
  end
`endif

endmodule
