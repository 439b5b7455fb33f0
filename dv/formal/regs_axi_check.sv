// Formal harness of the AXI4-Lite front end: one response per request, in order, nothing taken in reset.
module regs_axi_check #(
    parameter int ADDR_W = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_axil_awvalid,
    input logic [ADDR_W-1:0] i_axil_awaddr,
    input logic              i_axil_wvalid,
    input logic [      31:0] i_axil_wdata,
    input logic [       3:0] i_axil_wstrb,
    input logic              i_axil_bready,
    input logic              i_axil_arvalid,
    input logic [ADDR_W-1:0] i_axil_araddr,
    input logic              i_axil_rready,
    input logic              i_rsp_valid,
    input logic              i_rsp_err,
    input logic [      31:0] i_rsp_rdata
);

  localparam int WAIT_MAX = 3;  // cycles the engine and the master may wait
  localparam int ANSWER_MAX = 4 * WAIT_MAX + 4;  // request to response, both kinds waiting
  localparam int AGE_W = 5;

  logic              o_axil_awready;
  logic              o_axil_wready;
  logic              o_axil_bvalid;
  logic [       1:0] o_axil_bresp;
  logic              o_axil_arready;
  logic              o_axil_rvalid;
  logic [      31:0] o_axil_rdata;
  logic [       1:0] o_axil_rresp;
  logic              o_req_valid;
  logic              o_req_we;
  logic [ADDR_W-1:0] o_req_addr;
  logic [      31:0] o_req_wdata;
  logic              o_req_strb_ok;

  vt_regs_axi #(
      .ADDR_W(ADDR_W)
  ) u_axi (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_req_valid   (o_req_valid),
      .o_req_we      (o_req_we),
      .o_req_addr    (o_req_addr),
      .o_req_wdata   (o_req_wdata),
      .o_req_strb_ok (o_req_strb_ok),
      .i_rsp_valid   (i_rsp_valid),
      .i_rsp_we      (o_req_we),
      .i_rsp_err     (i_rsp_err),
      .i_rsp_rdata   (i_rsp_rdata)
  );

  // RESET IN THE FIRST CYCLE, THEN AT ANY TIME
  logic started_r = 1'b0;
  logic live_r;  // out of reset in the cycle before

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    live_r    <= i_rst_n;
  end

  // HANDSHAKES
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;

  assign aw_hs = i_axil_awvalid && o_axil_awready;
  assign w_hs  = i_axil_wvalid && o_axil_wready;
  assign b_hs  = o_axil_bvalid && i_axil_bready;
  assign ar_hs = i_axil_arvalid && o_axil_arready;
  assign r_hs  = o_axil_rvalid && i_axil_rready;

  // MASTER AND ENGINE
  // The master keeps a request up until it is taken and answers within
  // WAIT_MAX cycles; the engine answers the offered access within WAIT_MAX.
  logic              aw_stall_r;
  logic              w_stall_r;
  logic              ar_stall_r;
  logic [ADDR_W-1:0] awaddr_r;
  logic [      31:0] wdata_r;
  logic [       3:0] wstrb_r;
  logic [ADDR_W-1:0] araddr_r;
  logic [AGE_W-1:0] offer_age_r;
  logic [AGE_W-1:0] b_age_r;
  logic [AGE_W-1:0] r_age_r;

  always_ff @(posedge i_clk) begin
    aw_stall_r <= i_axil_awvalid && !o_axil_awready && i_rst_n;
    w_stall_r  <= i_axil_wvalid && !o_axil_wready && i_rst_n;
    ar_stall_r <= i_axil_arvalid && !o_axil_arready && i_rst_n;
    awaddr_r   <= i_axil_awaddr;
    wdata_r    <= i_axil_wdata;
    wstrb_r    <= i_axil_wstrb;
    araddr_r   <= i_axil_araddr;
    offer_age_r <= (o_req_valid && !i_rsp_valid && i_rst_n) ? offer_age_r + 1'b1 : '0;
    b_age_r     <= (o_axil_bvalid && !i_axil_bready) ? b_age_r + 1'b1 : '0;
    r_age_r     <= (o_axil_rvalid && !i_axil_rready) ? r_age_r + 1'b1 : '0;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (aw_stall_r && i_rst_n) begin
      assume (i_axil_awvalid && (i_axil_awaddr == awaddr_r));
    end
    if (w_stall_r && i_rst_n) begin
      assume (i_axil_wvalid && (i_axil_wdata == wdata_r) && (i_axil_wstrb == wstrb_r));
    end
    if (ar_stall_r && i_rst_n) begin
      assume (i_axil_arvalid && (i_axil_araddr == araddr_r));
    end
    if (i_rsp_valid) begin
      assume (o_req_valid && i_rst_n);
    end
    if (offer_age_r == AGE_W'(WAIT_MAX)) begin
      assume (!o_req_valid || i_rsp_valid);
    end
    if (b_age_r == AGE_W'(WAIT_MAX)) begin
      assume (i_axil_bready);
    end
    if (r_age_r == AGE_W'(WAIT_MAX)) begin
      assume (i_axil_rready);
    end
  end

  // SCOREBOARD
  // Counts of each channel since the reset, one bit each because the front
  // end holds one write and one read. The engine's answer to the read is kept
  // for the read response.
  logic              aw_open_r;
  logic              w_open_r;
  logic              ar_open_r;
  logic              b_due_r;  // the engine answered the write
  logic              r_due_r;
  logic [ADDR_W-1:0] aw_addr_r;
  logic [      31:0] w_data_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic [      31:0] r_data_r;
  logic [       1:0] r_resp_r;
  logic [       1:0] b_resp_r;
  logic [AGE_W-1:0] write_age_r;
  logic [AGE_W-1:0] read_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r   <= 1'b0;
      w_open_r    <= 1'b0;
      ar_open_r   <= 1'b0;
      b_due_r     <= 1'b0;
      r_due_r     <= 1'b0;
      write_age_r <= '0;
      read_age_r  <= '0;
    end else begin
      if (aw_hs) begin
        aw_open_r <= 1'b1;
        aw_addr_r <= i_axil_awaddr;
      end
      if (w_hs) begin
        w_open_r <= 1'b1;
        w_data_r <= i_axil_wdata;
      end
      if (ar_hs) begin
        ar_open_r <= 1'b1;
        ar_addr_r <= i_axil_araddr;
      end
      if (i_rsp_valid && o_req_we) begin
        b_due_r  <= 1'b1;
        b_resp_r <= i_rsp_err ? 2'b10 : 2'b00;
      end
      if (i_rsp_valid && !o_req_we) begin
        r_due_r  <= 1'b1;
        r_resp_r <= i_rsp_err ? 2'b10 : 2'b00;
        r_data_r <= i_rsp_err ? '0 : i_rsp_rdata;
      end
      if (b_hs) begin
        aw_open_r <= 1'b0;
        w_open_r  <= 1'b0;
        b_due_r   <= 1'b0;
      end
      if (r_hs) begin
        ar_open_r <= 1'b0;
        r_due_r   <= 1'b0;
      end
      write_age_r <= (aw_open_r && w_open_r && !b_hs) ? write_age_r + 1'b1 : '0;
      read_age_r  <= (ar_open_r && !r_hs) ? read_age_r + 1'b1 : '0;
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      // nothing accepted or answered in reset
      if (!i_rst_n) begin
        assert (!aw_hs && !w_hs && !ar_hs && !o_axil_bvalid && !o_axil_rvalid);
        assert (!o_axil_awready && !o_axil_wready && !o_axil_arready);
      end

      if (i_rst_n) begin
        // one request of each kind at a time, no second one taken
        assert (!(aw_hs && aw_open_r) && !(w_hs && w_open_r) && !(ar_hs && ar_open_r));

        // a response only for an accepted request, once, with its answer
        if (o_axil_bvalid) begin
          assert (aw_open_r && w_open_r && b_due_r && (o_axil_bresp == b_resp_r));
        end
        if (o_axil_rvalid) begin
          assert (ar_open_r && r_due_r && (o_axil_rresp == r_resp_r) && (o_axil_rdata == r_data_r));
        end
        if (i_rsp_valid) begin
          assert (o_req_we ? (aw_open_r && w_open_r && !b_due_r) : (ar_open_r && !r_due_r));
        end

        // the engine sees the accepted request
        if (o_req_valid && o_req_we) begin
          assert (aw_open_r && w_open_r && (o_req_addr == aw_addr_r) && (o_req_wdata == w_data_r));
        end
        if (o_req_valid && !o_req_we) begin
          assert (ar_open_r && (o_req_addr == ar_addr_r));
        end

        // every request is answered within a bound
        assert (write_age_r < AGE_W'(ANSWER_MAX));
        assert (read_age_r < AGE_W'(ANSWER_MAX));

        // state of the front end against the scoreboard
        assert (u_axi.aw_have_r == aw_open_r);
        assert (u_axi.w_have_r == w_open_r);
        assert (u_axi.ar_have_r == ar_open_r);
        assert (u_axi.bvalid_r == b_due_r);
        assert (u_axi.rvalid_r == r_due_r);
        assert (!aw_open_r || (u_axi.aw_addr_r == aw_addr_r));
        assert (!w_open_r || (u_axi.w_data_r == w_data_r));
        assert (!ar_open_r || (u_axi.ar_addr_r == ar_addr_r));
        assert (!b_due_r || (u_axi.bresp_r == b_resp_r));
        assert (!r_due_r || ((u_axi.rresp_r == r_resp_r) && (u_axi.rdata_r == r_data_r)));
      end
    end
  end

endmodule
