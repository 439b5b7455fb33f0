// Signals between the testbench classes and the engine.
interface tb_if (
    input logic clk
);
  logic                    rst_n;
  longint unsigned         cyc;  // cycle number of the current cycle

  // AXI4-LITE
  logic                    awvalid;
  logic                    awready;
  logic            [ 19:0] awaddr;
  logic            [  2:0] awprot;
  logic                    wvalid;
  logic                    wready;
  logic            [ 31:0] wdata;
  logic            [  3:0] wstrb;
  logic                    bvalid;
  logic                    bready;
  logic            [  1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic            [ 19:0] araddr;
  logic            [  2:0] arprot;
  logic                    rvalid;
  logic                    rready;
  logic            [ 31:0] rdata;
  logic            [  1:0] rresp;

  // TIME
  logic                    pps;

  // MII
  logic            [255:0] tx_data;
  logic            [ 31:0] tx_ctrl;
  logic            [255:0] rx_data;
  logic            [ 31:0] rx_ctrl;
endinterface
