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

  // HANDSHAKES
  // Counted at the rising edge from the values the engine samples there, apart from the driver.
  int unsigned             aw_handshakes;
  int unsigned             w_handshakes;
  int unsigned             b_handshakes;
  int unsigned             ar_handshakes;
  int unsigned             r_handshakes;
  longint unsigned         aw_cycle;  // cycle of the last handshake
  longint unsigned         w_cycle;
  longint unsigned         b_cycle;
  longint unsigned         ar_cycle;
  longint unsigned         r_cycle;

  always @(posedge clk) begin
    if (awvalid && awready) begin
      aw_handshakes <= aw_handshakes + 1;
      aw_cycle <= cyc;
    end
    if (wvalid && wready) begin
      w_handshakes <= w_handshakes + 1;
      w_cycle <= cyc;
    end
    if (bvalid && bready) begin
      b_handshakes <= b_handshakes + 1;
      b_cycle <= cyc;
    end
    if (arvalid && arready) begin
      ar_handshakes <= ar_handshakes + 1;
      ar_cycle <= cyc;
    end
    if (rvalid && rready) begin
      r_handshakes <= r_handshakes + 1;
      r_cycle <= cyc;
    end
  end

  // TRANSPORT CHECKSUM COVER
  // Written by the scoreboard for each frame whose stream asks for the correction
  int unsigned             csum_frames;  // advances once a frame
  logic            [  3:0] csum_stack;  // 2 * (3 * IPv6 + tags) + TCP, 15 for other offsets
  logic                    csum_written;
  logic            [  1:0] csum_column;  // of the start character
  logic                    csum_next_word;  // field in the word after the start word
  logic                    csum_odd_signature;
  logic                    csum_udp_ffff;
  logic                    csum_tcp_zero;
  logic            [  5:0] csum_cause;
  logic                    csum_shared_word;  // the last word of a corrected frame starts it
endinterface
