// Latency histogram edges of the analyzer configuration, shadow and active.
module vt_regs_an
  import vt_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_write,
    input  logic                                i_commit,
    input  logic      [AN_LAT_EDGE_INDEX_W-1:0] i_index,
    input  logic      [                   31:0] i_wdata,
    output logic      [                   31:0] o_rdata,
    output an_edges_t                           o_edges
);

  // STATE
  an_edges_t shadow_r;
  an_edges_t shadow_nxt;
  an_edges_t active_r;
  an_edges_t active_nxt;

  // SHADOW WRITE AND COMMIT
  // The slot after the last edge is reserved: it reads 0 and ignores writes.
  always_comb begin
    shadow_nxt = shadow_r;
    active_nxt = active_r;
    if (i_write && (i_index < AN_LAT_EDGE_INDEX_W'(AN_LAT_EDGES))) begin
      shadow_nxt[i_index] = i_wdata[AN_LAT_EDGE_W-1:0];
    end
    if (i_commit) begin
      active_nxt = shadow_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      active_r <= '0;
    end else begin
      shadow_r <= shadow_nxt;
      active_r <= active_nxt;
    end
  end

  // OUTPUTS
  assign o_rdata = (i_index < AN_LAT_EDGE_INDEX_W'(AN_LAT_EDGES)) ? 32'(shadow_r[i_index]) : '0;
  assign o_edges = active_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> (active_r == $past(
      shadow_r
  )))
  else $error("vt_regs_an: commit did not copy the shadow edges");
`endif

endmodule
