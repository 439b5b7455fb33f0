  // MUTANT FRONT END
  // Fed with the same AXI inputs and the same engine responses as u_axi.
  logic                     mutant_awready;
  logic                     mutant_wready;
  logic                     mutant_bvalid;
  logic        [       1:0] mutant_bresp;
  logic                     mutant_arready;
  logic                     mutant_rvalid;
  logic        [      31:0] mutant_rdata;
  logic        [       1:0] mutant_rresp;
  logic                     mutant_req_valid;
  logic                     mutant_req_we;
  logic        [ADDR_W-1:0] mutant_req_addr;
  logic        [DATA_W-1:0] mutant_req_wdata;
  logic                     mutant_req_strb_ok;

  vt_regs_axi_mutant #(
      .ADDR_W(ADDR_W)
  ) u_axi_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(mutant_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (mutant_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (mutant_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (mutant_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(mutant_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (mutant_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (mutant_rdata),
      .o_axil_rresp  (mutant_rresp),
      .o_req_valid   (mutant_req_valid),
      .o_req_we      (mutant_req_we),
      .o_req_addr    (mutant_req_addr),
      .o_req_wdata   (mutant_req_wdata),
      .o_req_strb_ok (mutant_req_strb_ok),
      .i_rsp_valid   (resp_go),
      .i_rsp_we      (op_we_r),
      .i_rsp_err     (resp_err),
      .i_rsp_rdata   (resp_data)
  );

  // CHECKS
  // The engine samples the request only when it is idle, so the two front
  // ends must agree on the AXI port always and on the request then.
  reg proof_started = 1'b0;

  always @(posedge i_clk) begin
    proof_started <= 1'b1;
  end

  always @* begin
    if (!proof_started) assume (!i_rst_n);
  end

  always @* begin
    if (proof_started) begin
      assert ({mutant_awready, mutant_wready, mutant_arready} ==
              {o_axil_awready, o_axil_wready, o_axil_arready});
      assert ({mutant_bvalid, mutant_bresp} == {o_axil_bvalid, o_axil_bresp});
      assert ({mutant_rvalid, mutant_rresp, mutant_rdata} ==
              {o_axil_rvalid, o_axil_rresp, o_axil_rdata});
      assert (mutant_req_valid == req_valid);
      if (state_r == ENG_IDLE && req_valid) begin
        assert ({mutant_req_we, mutant_req_addr, mutant_req_wdata, mutant_req_strb_ok} ==
                {req_we, req_addr, req_wdata, req_strb_ok});
      end
    end
  end
