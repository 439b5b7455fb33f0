// AXI4-Lite slave front end: channel holding registers, access order and responses.
module vt_regs_axi #(
    parameter int ADDR_W = 20
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // AXI4-LITE
    input  logic              i_axil_awvalid,
    output logic              o_axil_awready,
    input  logic [ADDR_W-1:0] i_axil_awaddr,
    input  logic              i_axil_wvalid,
    output logic              o_axil_wready,
    input  logic [      31:0] i_axil_wdata,
    input  logic [       3:0] i_axil_wstrb,
    output logic              o_axil_bvalid,
    input  logic              i_axil_bready,
    output logic [       1:0] o_axil_bresp,
    input  logic              i_axil_arvalid,
    output logic              o_axil_arready,
    input  logic [ADDR_W-1:0] i_axil_araddr,
    output logic              o_axil_rvalid,
    input  logic              i_axil_rready,
    output logic [      31:0] o_axil_rdata,
    output logic [       1:0] o_axil_rresp,
    // NEXT ACCESS
    output logic              o_req_valid,
    output logic              o_req_we,
    output logic [ADDR_W-1:0] o_req_addr,
    output logic [      31:0] o_req_wdata,
    output logic              o_req_strb_ok,
    // RESPONSE
    input  logic              i_rsp_valid,
    input  logic              i_rsp_we,
    input  logic              i_rsp_err,
    input  logic [      31:0] i_rsp_rdata
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic              aw_hs;
  logic              w_hs;
  logic              b_hs;
  logic              ar_hs;
  logic              r_hs;
  logic              aw_have_r;
  logic              aw_have_nxt;
  logic              w_have_r;
  logic              w_have_nxt;
  logic              ar_have_r;
  logic              ar_have_nxt;
  logic [ADDR_W-1:0] aw_addr_r;
  logic [      31:0] w_data_r;
  logic [       3:0] w_strb_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic              wr_last_half;
  logic              wr_waiting;
  logic              rd_waiting;
  logic              rd_pick;
  logic              rd_first_r;
  logic              rd_first_nxt;
  logic              bvalid_r;
  logic              bvalid_nxt;
  logic [       1:0] bresp_r;
  logic [       1:0] bresp_nxt;
  logic              rvalid_r;
  logic              rvalid_nxt;
  logic [       1:0] rresp_r;
  logic [       1:0] rresp_nxt;
  logic [      31:0] rdata_r;
  logic [      31:0] rdata_nxt;

  // HANDSHAKES
  // Ready and valid outputs are gated by the block reset so they are low in
  // every cycle it is held and high in the first cycle after it.
  assign o_axil_awready = i_rst_n && !aw_have_r;
  assign o_axil_wready = i_rst_n && !w_have_r;
  assign o_axil_arready = i_rst_n && !ar_have_r;
  assign o_axil_bvalid = i_rst_n && bvalid_r;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rvalid = i_rst_n && rvalid_r;
  assign o_axil_rresp = rresp_r;
  assign o_axil_rdata = rdata_r;

  assign aw_hs = i_axil_awvalid && o_axil_awready;
  assign w_hs = i_axil_wvalid && o_axil_wready;
  assign ar_hs = i_axil_arvalid && o_axil_arready;
  assign b_hs = o_axil_bvalid && i_axil_bready;
  assign r_hs = o_axil_rvalid && i_axil_rready;

  assign wr_last_half = (aw_hs || w_hs) && (aw_have_r || aw_hs) && (w_have_r || w_hs);
  assign wr_waiting = aw_have_r && w_have_r && !bvalid_r;
  assign rd_waiting = ar_have_r && !rvalid_r;

  // ACCESS ORDER
  // A read goes first only if it was accepted before the cycle that completed
  // the pending write.
  always_comb begin
    aw_have_nxt  = aw_have_r;
    w_have_nxt   = w_have_r;
    ar_have_nxt  = ar_have_r;
    rd_first_nxt = rd_first_r;

    if (aw_hs) begin
      aw_have_nxt = 1'b1;
    end
    if (w_hs) begin
      w_have_nxt = 1'b1;
    end
    if (b_hs) begin
      aw_have_nxt = 1'b0;
      w_have_nxt  = 1'b0;
    end
    if (ar_hs) begin
      ar_have_nxt = 1'b1;
    end
    if (r_hs) begin
      ar_have_nxt = 1'b0;
    end

    if (ar_hs) begin
      rd_first_nxt = !(wr_waiting || wr_last_half);
    end else if (wr_last_half && rd_waiting) begin
      rd_first_nxt = 1'b1;
    end
  end

  // An access stays offered until its response is registered, so the engine
  // takes it only when it is idle.
  assign rd_pick = rd_waiting && (rd_first_r || !wr_waiting);
  assign o_req_valid = rd_pick || wr_waiting;
  assign o_req_we = !rd_pick;
  assign o_req_addr = rd_pick ? ar_addr_r : aw_addr_r;
  assign o_req_wdata = w_data_r;
  assign o_req_strb_ok = (w_strb_r == 4'hF);

  // RESPONSES
  always_comb begin
    bvalid_nxt = bvalid_r;
    bresp_nxt  = bresp_r;
    rvalid_nxt = rvalid_r;
    rresp_nxt  = rresp_r;
    rdata_nxt  = rdata_r;

    if (b_hs) begin
      bvalid_nxt = 1'b0;
    end
    if (r_hs) begin
      rvalid_nxt = 1'b0;
    end

    if (i_rsp_valid && i_rsp_we) begin
      bvalid_nxt = 1'b1;
      bresp_nxt  = i_rsp_err ? RESP_SLVERR : RESP_OKAY;
    end
    if (i_rsp_valid && !i_rsp_we) begin
      rvalid_nxt = 1'b1;
      rresp_nxt  = i_rsp_err ? RESP_SLVERR : RESP_OKAY;
      rdata_nxt  = i_rsp_err ? '0 : i_rsp_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_have_r <= 1'b0;
      w_have_r <= 1'b0;
      ar_have_r <= 1'b0;
      rd_first_r <= 1'b0;
      bvalid_r <= 1'b0;
      rvalid_r <= 1'b0;
      bresp_r <= RESP_OKAY;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else begin
      aw_have_r <= aw_have_nxt;
      w_have_r <= w_have_nxt;
      ar_have_r <= ar_have_nxt;
      rd_first_r <= rd_first_nxt;
      bvalid_r <= bvalid_nxt;
      rvalid_r <= rvalid_nxt;
      bresp_r <= bresp_nxt;
      rresp_r <= rresp_nxt;
      rdata_r <= rdata_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_hs) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
    if (ar_hs) begin
      ar_addr_r <= i_axil_araddr;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ))
  else $error("vt_regs_axi: write response dropped before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      {o_axil_rresp, o_axil_rdata}
  ))
  else $error("vt_regs_axi: read response dropped before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid |-> aw_have_r && w_have_r)
  else $error("vt_regs_axi: write response without a write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid |-> ar_have_r)
  else $error("vt_regs_axi: read response without a read");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid |-> (i_rsp_we ? wr_waiting : rd_waiting))
  else $error("vt_regs_axi: response for an access not offered");

  assert property (@(posedge i_clk) !i_rst_n |->
      !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid)
  else $error("vt_regs_axi: AXI port active during the block reset");

  // One response per request, carrying the engine's answer
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_hs |=> !o_axil_bvalid)
  else $error("vt_regs_axi: second write response for one write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_hs |=> !o_axil_rvalid)
  else $error("vt_regs_axi: second read response for one read");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid && !i_rsp_we |=>
      o_axil_rvalid && (o_axil_rdata === ($past(
      i_rsp_err
  ) ? '0 : $past(
      i_rsp_rdata
  ))))
  else $error("vt_regs_axi: read response differs from the engine's answer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> (o_req_we ? (aw_have_r && w_have_r) : ar_have_r))
  else $error("vt_regs_axi: access offered without its request");
`endif

endmodule
