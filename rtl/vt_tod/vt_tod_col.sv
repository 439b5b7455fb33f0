// Time of one MII column: a word time plus k quarter increments.
module vt_tod_col
  import vt_pkg::*;
#(
    parameter int COL = 0,  // column index k, 0 to 3
    parameter bit ROUND = 1'b0,  // round to the nearest ns instead of truncating
    parameter int QUARTER_W = 39
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,    // assertions only
    input  tod_t                 i_time,
    input  logic [QUARTER_W-1:0] i_quarter,  // quarter increment, fraction units
    output logic [    SEC_W-1:0] o_sec,
    output logic [     NS_W-1:0] o_ns,
    output logic [RX_FRAC_W-1:0] o_frac
);

  localparam int QNS_W = QUARTER_W - FRAC_W;
  localparam int SMALL_W = QNS_W + 2;
  localparam int ADD_W = SMALL_W + 1;
  localparam logic [NS_W:0] NS_WRAP = {1'b0, NS_PER_SEC};

  logic [ QNS_W-1:0] quarter_ns;
  logic [FRAC_W-1:0] quarter_frac;

  assign quarter_ns   = i_quarter[QUARTER_W-1:FRAC_W];
  assign quarter_frac = i_quarter[FRAC_W-1:0];

  // FRACTION
  logic [ FRAC_W+1:0] frac_sum;
  logic [SMALL_W-1:0] small_ns;

  always_comb begin
    frac_sum = {2'b00, i_time.frac};
    small_ns = '0;
    if (COL[0]) begin
      frac_sum = frac_sum + {2'b00, quarter_frac};
      small_ns = small_ns + SMALL_W'(quarter_ns);
    end
    if (COL[1]) begin
      frac_sum = frac_sum + {1'b0, quarter_frac, 1'b0};
      small_ns = small_ns + {1'b0, quarter_ns, 1'b0};
    end
  end

  logic [  SEC_W-1:0] sec_a_r;
  logic [   NS_W-1:0] ns_a_r;
  logic [ FRAC_W-1:0] frac_a_r;
  logic [        1:0] carry_a_r;
  logic [SMALL_W-1:0] small_a_r;

  always_ff @(posedge i_clk) begin
    sec_a_r   <= i_time.sec;
    ns_a_r    <= i_time.ns;
    frac_a_r  <= frac_sum[FRAC_W-1:0];
    carry_a_r <= frac_sum[FRAC_W+1:FRAC_W];
    small_a_r <= small_ns;
  end

  // NANOSECONDS
  // The input is normalized and the addend is under 256 ns, so one
  // subtraction of 10^9 is enough.
  logic [ADD_W-1:0] ns_add;
  logic [ NS_W-1:0] ns_plain;
  logic [   NS_W:0] ns_wrapped;

  assign ns_add = ADD_W'(small_a_r) + ADD_W'(carry_a_r) + ADD_W'(ROUND && frac_a_r[FRAC_W-1]);
  assign ns_plain = ns_a_r + NS_W'(ns_add);
  assign ns_wrapped = {1'b0, ns_a_r} + (NS_W + 1)'(ns_add) - NS_WRAP;

  logic [    SEC_W-1:0] sec_b_r;
  logic [     NS_W-1:0] ns_b_r;
  logic                 wrap_b_r;
  logic [RX_FRAC_W-1:0] frac_b_r;

  always_ff @(posedge i_clk) begin
    sec_b_r  <= sec_a_r;
    wrap_b_r <= !ns_wrapped[NS_W];
    ns_b_r   <= ns_wrapped[NS_W] ? ns_plain : ns_wrapped[NS_W-1:0];
    frac_b_r <= frac_a_r[FRAC_W-1-:RX_FRAC_W];
  end

  // SECONDS
  logic [    SEC_W-1:0] sec_c_r;
  logic [     NS_W-1:0] ns_c_r;
  logic [RX_FRAC_W-1:0] frac_c_r;

  always_ff @(posedge i_clk) begin
    sec_c_r  <= sec_b_r + SEC_W'(wrap_b_r);
    ns_c_r   <= ns_b_r;
    frac_c_r <= frac_b_r;
  end

  assign o_sec  = sec_c_r;
  assign o_ns   = ns_c_r;
  assign o_frac = frac_c_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_time.ns
  ) |-> i_time.ns < NS_PER_SEC)
  else $error("vt_tod_col: nanoseconds not normalized");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      ns_b_r
  ) |=> ns_c_r < NS_PER_SEC)
  else $error("vt_tod_col: column nanoseconds out of range");
`endif

endmodule
