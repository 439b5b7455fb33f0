// Scheduler control registers: the shadowed length mix table.
module vt_regs_sched
  import vt_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_we,
    input  logic     [      4:0] i_word,
    input  logic     [LEN_W-1:0] i_wdata,
    output logic     [     31:0] o_rdata,
    output logic                 o_mapped,
    input  logic                 i_commit,
    output mix_cfg_t             o_mix
);

  localparam logic [1:0] GROUP_MIX_LEN = 2'd0;
  localparam logic [1:0] GROUP_MIX_WEIGHT = 2'd1;

  // The thesis's frame-size set with equal weights
  localparam mix_cfg_t MIX_RESET = '{
      len: {14'd1518, 14'd1280, 14'd1024, 14'd888, 14'd512, 14'd256, 14'd128, 14'd64},
      weight: {MIX_ENTRIES{8'd1}}
  };

  mix_cfg_t       shadow_r;
  mix_cfg_t       active_r;
  logic     [1:0] group;
  logic     [2:0] entry;

  assign group = i_word[4:3];
  assign entry = i_word[2:0];
  assign o_mapped = (group == GROUP_MIX_LEN) || (group == GROUP_MIX_WEIGHT);

  // WRITE AND COMMIT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= MIX_RESET;
      active_r <= MIX_RESET;
    end else begin
      if (i_we && (group == GROUP_MIX_LEN)) begin
        shadow_r.len[entry] <= i_wdata;
      end
      if (i_we && (group == GROUP_MIX_WEIGHT)) begin
        shadow_r.weight[entry] <= i_wdata[MIX_WEIGHT_W-1:0];
      end
      if (i_commit) begin
        active_r <= shadow_r;
      end
    end
  end

  // READ
  always_comb begin
    o_rdata = '0;
    if (group == GROUP_MIX_LEN) begin
      o_rdata = 32'(shadow_r.len[entry]);
    end else if (group == GROUP_MIX_WEIGHT) begin
      o_rdata = 32'(shadow_r.weight[entry]);
    end
  end

  assign o_mix = active_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> o_mapped)
  else $error("vt_regs_sched: write to an unmapped word");
`endif

endmodule
