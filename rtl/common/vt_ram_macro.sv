// One ASAP7 fakeram macro behind a common 256-bit port.
module vt_ram_macro #(
    parameter int KIND = 0
) (
    input  logic         i_clk,
    input  logic         i_ce,
    input  logic         i_we,
    // Narrower macros leave the upper address and data bits open.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 10:0] i_addr,
    input  logic [255:0] i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [255:0] o_rdata
);

  generate
    case (KIND)
      0: begin : g_2048x39
        logic [38:0] rdata;
        fakeram7_2048x39 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[10:0]),
            .wd_in  (i_wdata[38:0]),
            .rd_out (rdata)
        );
        assign o_rdata = 256'(rdata);
      end
      1: begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[7:0]),
            .wd_in  (i_wdata),
            .rd_out (o_rdata)
        );
      end
      2: begin : g_256x32
        logic [31:0] rdata;
        fakeram7_256x32 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[7:0]),
            .wd_in  (i_wdata[31:0]),
            .rd_out (rdata)
        );
        assign o_rdata = 256'(rdata);
      end
      3: begin : g_256x34
        logic [33:0] rdata;
        fakeram7_256x34 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[7:0]),
            .wd_in  (i_wdata[33:0]),
            .rd_out (rdata)
        );
        assign o_rdata = 256'(rdata);
      end
      4: begin : g_128x64
        logic [63:0] rdata;
        fakeram7_128x64 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[6:0]),
            .wd_in  (i_wdata[63:0]),
            .rd_out (rdata)
        );
        assign o_rdata = 256'(rdata);
      end
      5: begin : g_64x256
        fakeram7_64x256 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[5:0]),
            .wd_in  (i_wdata),
            .rd_out (o_rdata)
        );
      end
      6: begin : g_64x28
        logic [27:0] rdata;
        fakeram7_64x28 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[5:0]),
            .wd_in  (i_wdata[27:0]),
            .rd_out (rdata)
        );
        assign o_rdata = 256'(rdata);
      end
      7: begin : g_64x25
        logic [24:0] rdata;
        fakeram7_64x25 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[5:0]),
            .wd_in  (i_wdata[24:0]),
            .rd_out (rdata)
        );
        assign o_rdata = 256'(rdata);
      end
      default:
      begin : g_64x21
        logic [20:0] rdata;
        fakeram7_64x21 u_ram (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(i_addr[5:0]),
            .wd_in  (i_wdata[20:0]),
            .rd_out (rdata)
        );
        assign o_rdata = 256'(rdata);
      end
    endcase
  endgenerate

endmodule
