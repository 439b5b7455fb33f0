// Top level of the engine testbench.
module tb_top;
  import tb_pkg::*;

  logic clk;
  longint unsigned max_cycles;

  // CLOCK
  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  tb_if vif (.clk(clk));

  // CYCLE NUMBER
  // The edge that samples i_rst_n low for the last time starts cycle 0.
  always @(posedge clk) begin
    if (!vif.rst_n) vif.cyc <= 0;
    else vif.cyc <= vif.cyc + 1;
  end

  vt_engine u_dut (
      .i_clk         (clk),
      .i_rst_n       (vif.rst_n),
      .i_axil_awvalid(vif.awvalid),
      .o_axil_awready(vif.awready),
      .i_axil_awaddr (vif.awaddr),
      .i_axil_awprot (vif.awprot),
      .i_axil_wvalid (vif.wvalid),
      .o_axil_wready (vif.wready),
      .i_axil_wdata  (vif.wdata),
      .i_axil_wstrb  (vif.wstrb),
      .o_axil_bvalid (vif.bvalid),
      .i_axil_bready (vif.bready),
      .o_axil_bresp  (vif.bresp),
      .i_axil_arvalid(vif.arvalid),
      .o_axil_arready(vif.arready),
      .i_axil_araddr (vif.araddr),
      .i_axil_arprot (vif.arprot),
      .o_axil_rvalid (vif.rvalid),
      .i_axil_rready (vif.rready),
      .o_axil_rdata  (vif.rdata),
      .o_axil_rresp  (vif.rresp),
      .i_pps         (vif.pps),
      .o_tx_mii_data (vif.tx_data),
      .o_tx_mii_ctrl (vif.tx_ctrl),
      .i_rx_mii_data (vif.rx_data),
      .i_rx_mii_ctrl (vif.rx_ctrl)
  );

  tb_cover_csum u_cover_csum (
      .i_clk          (clk),
      .i_frames       (vif.csum_frames),
      .i_stack        (vif.csum_stack),
      .i_written      (vif.csum_written),
      .i_column       (vif.csum_column),
      .i_next_word    (vif.csum_next_word),
      .i_odd_signature(vif.csum_odd_signature),
      .i_udp_ffff     (vif.csum_udp_ffff),
      .i_tcp_zero     (vif.csum_tcp_zero),
      .i_cause        (vif.csum_cause),
      .i_shared_word  (vif.csum_shared_word)
  );

  // TEST
  initial begin
    tb_tests tests;
    string   name;
    vif.rst_n = 1'b0;
    vif.cyc = 0;
    vif.csum_frames = 0;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST given");
    tests = new(vif);
    tests.run(name);
    $finish;
  end

  // WATCHDOG
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    forever begin
      @(posedge clk);
      if (vif.cyc > max_cycles) $fatal(1, "watchdog: cycle %0d reached without an end", vif.cyc);
    end
  end

  // AXI4-LITE HANDSHAKE RULES
  property p_hold(logic valid, logic ready, logic [31:0] payload);
    @(posedge clk) disable iff (!vif.rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(vif.awvalid, vif.awready, 32'(vif.awaddr)));
  a_w_hold :
  assert property (p_hold(vif.wvalid, vif.wready, vif.wdata));
  a_ar_hold :
  assert property (p_hold(vif.arvalid, vif.arready, 32'(vif.araddr)));
  a_b_hold :
  assert property (p_hold(vif.bvalid, vif.bready, 32'(vif.bresp)));
  a_r_hold :
  assert property (p_hold(vif.rvalid, vif.rready, vif.rdata));
  a_r_resp_hold :
  assert property (p_hold(vif.rvalid, vif.rready, 32'(vif.rresp)));

  // One write and one read at a time: no new transfer once one is taken until its response ends
  logic write_open;
  logic data_open;
  logic read_open;
  always @(posedge clk) begin
    if (!vif.rst_n) begin
      write_open <= 1'b0;
      data_open  <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (vif.awvalid && vif.awready) write_open <= 1'b1;
      else if (vif.bvalid && vif.bready) write_open <= 1'b0;
      if (vif.wvalid && vif.wready) data_open <= 1'b1;
      else if (vif.bvalid && vif.bready) data_open <= 1'b0;
      if (vif.arvalid && vif.arready) read_open <= 1'b1;
      else if (vif.rvalid && vif.rready) read_open <= 1'b0;
    end
  end

  a_aw_closed :
  assert property (@(posedge clk) disable iff (!vif.rst_n) write_open |-> !vif.awready);
  a_w_closed :
  assert property (@(posedge clk) disable iff (!vif.rst_n) data_open |-> !vif.wready);
  a_ar_closed :
  assert property (@(posedge clk) disable iff (!vif.rst_n) read_open |-> !vif.arready);
  a_b_after_write :
  assert property (@(posedge clk) disable iff (!vif.rst_n) vif.bvalid |-> write_open && data_open);
  a_r_after_read :
  assert property (@(posedge clk) disable iff (!vif.rst_n) vif.rvalid |-> read_open);
  a_resp_code :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   (vif.bvalid |-> vif.bresp inside {RESP_OKAY, RESP_SLVERR}) and
                   (vif.rvalid |-> vif.rresp inside {RESP_OKAY, RESP_SLVERR}));
  a_reset_quiet :
  assert property (@(posedge clk) !vif.rst_n && !$past(
      vif.rst_n
  ) |-> !vif.awready && !vif.wready && !vif.arready && !vif.bvalid && !vif.rvalid);
endmodule
