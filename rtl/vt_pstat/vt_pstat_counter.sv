// 64-bit event counter with a split carry.
module vt_pstat_counter #(
    parameter int INC_W = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [INC_W-1:0] i_inc,
    input  logic             i_restart,  // drop the count, keep this cycle's events
    output logic [     63:0] o_value     // events of the earlier cycles
);

  localparam int HALF_W = 32;

  // The low half carries into the high half one cycle later. The pending carry
  // is folded into o_value, so the value is exact in every cycle.
  logic [HALF_W-1:0] low_r;
  logic [HALF_W-1:0] low_nxt;
  logic              carry_r;
  logic              carry_nxt;
  logic [HALF_W-1:0] high_r;
  logic [HALF_W-1:0] high_nxt;
  logic [HALF_W-1:0] high_sum;

  always_comb begin
    high_sum = high_r + HALF_W'(carry_r);
    {carry_nxt, low_nxt} = {1'b0, i_restart ? '0 : low_r} + (HALF_W + 1)'(i_inc);
    high_nxt = i_restart ? '0 : high_sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      carry_r <= 1'b0;
      high_r  <= '0;
    end else begin
      low_r   <= low_nxt;
      carry_r <= carry_nxt;
      high_r  <= high_nxt;
    end
  end

  assign o_value = {high_sum, low_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_restart, i_inc}))
  else $error("vt_pstat_counter: unknown input");
`endif

endmodule
