// Scheduler control registers: the shadowed length mix table and the skip count view.
module vt_regs_sched
  import vt_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_we,
    input  logic     [         4:0] i_word,
    input  logic     [   LEN_W-1:0] i_wdata,
    output logic     [        31:0] o_rdata,
    output logic                    o_mapped,
    output logic                    o_read_only,
    output logic                    o_wait,           // the count does not yet follow the selection
    input  logic                    i_commit,
    output mix_cfg_t                o_mix,
    output logic     [TX_SID_W-1:0] o_abs_skip_sel,
    input  logic     [        31:0] i_abs_skip_count
);

  localparam logic [1:0] GROUP_MIX_LEN = 2'd0;
  localparam logic [1:0] GROUP_MIX_WEIGHT = 2'd1;
  localparam logic [4:0] WORD_SKIP_SELECT = 5'h10;
  localparam logic [4:0] WORD_SKIP_COUNT = 5'h11;
  localparam int SKIP_LAG = 6;  // cycles from a selection to its count

  // The thesis's frame-size set with equal weights
  localparam mix_cfg_t MIX_RESET = '{
      len: {14'd1518, 14'd1280, 14'd1024, 14'd888, 14'd512, 14'd256, 14'd128, 14'd64},
      weight: {MIX_ENTRIES{8'd1}}
  };

  mix_cfg_t                shadow_r;
  mix_cfg_t                active_r;
  logic     [         1:0] group;
  logic     [         2:0] entry;
  logic     [TX_SID_W-1:0] skip_sel_r;
  logic     [         2:0] skip_age_r;  // cycles since the selection changed, saturating

  assign group = i_word[4:3];
  assign entry = i_word[2:0];
  assign o_mapped = (group == GROUP_MIX_LEN) || (group == GROUP_MIX_WEIGHT) ||
      (i_word == WORD_SKIP_SELECT) || (i_word == WORD_SKIP_COUNT);
  assign o_read_only = (i_word == WORD_SKIP_COUNT);
  assign o_wait = (i_word == WORD_SKIP_COUNT) && (skip_age_r < 3'(SKIP_LAG));

  // SKIP COUNT SELECTION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_sel_r <= '0;
      skip_age_r <= '0;
    end else if (i_we && (i_word == WORD_SKIP_SELECT)) begin
      skip_sel_r <= i_wdata[TX_SID_W-1:0];
      skip_age_r <= '0;
    end else if (skip_age_r != '1) begin
      skip_age_r <= skip_age_r + 1'b1;
    end
  end

  assign o_abs_skip_sel = skip_sel_r;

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
    end else if (i_word == WORD_SKIP_SELECT) begin
      o_rdata = 32'(skip_sel_r);
    end else if (i_word == WORD_SKIP_COUNT) begin
      o_rdata = i_abs_skip_count;
    end
  end

  assign o_mix = active_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> o_mapped)
  else $error("vt_regs_sched: write to an unmapped word");
`endif

endmodule
