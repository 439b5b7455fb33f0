// Synchronizer for one asynchronous bit.
module vt_sync #(
    parameter int STAGES = 2,
    parameter bit RESET  = 1'b1  // clear the chain in reset, or keep sampling through it
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  // Keep the chain free of logic between flops to give metastability the
  // whole period to resolve.
  logic [STAGES-1:0] chain_r;

  if (RESET) begin : g_reset
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        chain_r <= '0;
      end else begin
        chain_r <= {chain_r[STAGES-2:0], i_d};
      end
    end
  end else begin : g_free
    // Unused when the chain runs through reset
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rst_n;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_rst_n = i_rst_n;

    always_ff @(posedge i_clk) begin
      chain_r <= {chain_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = chain_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "vt_sync: STAGES must be at least 2");
  end
`endif

endmodule
