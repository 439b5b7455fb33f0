// Known control outputs of the engine netlist after its first reset.
module tb_gate_known (
    input logic         clk,
    input logic         rst_n,
    input logic         awready,
    input logic         wready,
    input logic         bvalid,
    input logic [  1:0] bresp,
    input logic         arready,
    input logic         rvalid,
    input logic [  1:0] rresp,
    input logic [ 31:0] rdata,
    input logic [ 31:0] tx_ctrl,
    input logic [255:0] tx_data
);

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // ASSERTIONS
  a_control_known :
  assert property (@(posedge clk) reset_seen && rst_n |-> !$isunknown(
      {awready, wready, bvalid, arready, rvalid, tx_ctrl, tx_data}
  ));

  a_bresp_known :
  assert property (@(posedge clk) reset_seen && rst_n && bvalid |-> !$isunknown(bresp));

  a_rdata_known :
  assert property (@(posedge clk) reset_seen && rst_n && rvalid |-> !$isunknown({rresp, rdata}));

endmodule

bind tb_top tb_gate_known u_gate_known (
    .clk    (clk),
    .rst_n  (vif.rst_n),
    .awready(vif.awready),
    .wready (vif.wready),
    .bvalid (vif.bvalid),
    .bresp  (vif.bresp),
    .arready(vif.arready),
    .rvalid (vif.rvalid),
    .rresp  (vif.rresp),
    .rdata  (vif.rdata),
    .tx_ctrl(vif.tx_ctrl),
    .tx_data(vif.tx_data)
);
