// Frame length choice: fixed or stepped, random over a range, or weighted from the mix table.
module vt_sched_len
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                   i_clk,
    input  mix_cfg_t               i_mix,
    input  len_mode_e              i_len_mode,
    input  logic      [ LEN_W-1:0] i_len_a,
    input  logic      [ LEN_W-1:0] i_len_b,
    input  logic      [ LEN_W-1:0] i_len_raw,
    input  logic      [DRAW_W-1:0] i_draw,
    output logic      [ LEN_W-1:0] o_len
);

  // MIX TABLE
  // The running sums of the weights are registered. The active table changes
  // only with a commit, and no frame is generated in the cycle after one.
  logic [MIX_ENTRIES-1:0][    LEN_W-1:0] mix_len_r;
  logic [MIX_ENTRIES-1:0][MIX_SUM_W-1:0] mix_bound_r;
  logic [MIX_ENTRIES-1:0][MIX_SUM_W-1:0] mix_bound_nxt;
  logic [  MIX_SUM_W-1:0]                mix_sum;

  always_comb begin
    mix_sum = '0;
    for (int entry = 0; entry < MIX_ENTRIES; entry++) begin
      mix_sum = mix_sum + MIX_SUM_W'(i_mix.weight[entry]);
      mix_bound_nxt[entry] = mix_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    mix_len_r   <= i_mix.len;
    mix_bound_r <= mix_bound_nxt;
  end

  // RANDOM LENGTH
  // The lower bound joins the product's sum, so that a single carry chain
  // follows the multiply.
  logic [         LEN_W:0] span;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DRAW_W+LEN_W-1:0] random_sum;  // the low bits fall below the length
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       LEN_W-1:0] random_pick;

  always_comb begin
    span        = {1'b0, i_len_b} - {1'b0, i_len_a} + 1'b1;
    random_sum  = (DRAW_W + LEN_W)'(i_draw) * (DRAW_W + LEN_W)'(span) + {i_len_a, DRAW_W'(0)};
    random_pick = (i_len_b < i_len_a) ? i_len_a : random_sum[DRAW_W+:LEN_W];
  end

  // LENGTH
  always_comb begin
    case (i_len_mode)
      LEN_RANDOM: o_len = random_pick;
      LEN_WEIGHTED:
      o_len = mix_len(i_draw, mix_bound_r[MIX_ENTRIES-1], mix_bound_r, mix_len_r, i_len_a);
      default: o_len = i_len_raw;
    endcase
  end

endmodule
