// Schedule time of the first column at or after a time of day, over a pipeline.
module vt_sched_tconv
  import vt_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic   [TX_SID_W-1:0] i_row,
    input  logic                  i_flag,
    input  tod_t                  i_target,
    input  tod_t                  i_now,
    input  stime_t                i_stime,
    input  logic   [INC_NS_W-1:0] i_inc_ns,
    input  logic   [  FRAC_W-1:0] i_inc_frac,
    input  logic                  i_slew_active,
    input  logic   [  FRAC_W-1:0] i_slew_frac,
    output logic                  o_valid,
    output logic   [TX_SID_W-1:0] o_row,
    output logic                  o_flag,
    output logic                  o_near,
    output stime_t                o_key
);

  // The target counts as near once it is at most 4,096 ns ahead. The first
  // estimate takes the nominal 0.64 ns per column, and one column step either
  // way then makes it exact for any increment within 100 ppm of nominal. The
  // estimate reads the difference to 1/256 ns, which moves it by less than
  // 0.01 column and keeps it within that step.
  localparam int NEAR_NS_W = 12;
  localparam int DIFF_W = NEAR_NS_W + 1 + FRAC_W;  // up to 4,096 ns
  localparam int COL_W = 14;  // columns of 4,096 ns and the step beyond
  localparam int EST_FRAC_W = 8;
  localparam int EST_IN_W = DIFF_W - FRAC_W + EST_FRAC_W;
  localparam int EST_SHIFT = EST_FRAC_W + 4;  // columns = ns * 25 / 16
  localparam int SCALED_W = EST_IN_W + 5;
  localparam logic [NS_W:0] NS_WRAP = {1'b0, NS_PER_SEC};

  // Column times are compared with the target modulo 2^36 (8 ns either way),
  // which covers the column or two between them near the answer.
  localparam int ERR_W = FRAC_W + 4;
  localparam int HALF_W = ERR_W / 2;
  localparam int SUM_W = HALF_W + 3;  // a half of up to eight terms
  localparam int PARTS = 3;
  localparam int PART_W = ERR_W / PARTS;  // quarter bits per partial product
  localparam int PRODUCT_W = COL_W + PART_W;
  localparam int INC_USED_W = ERR_W + 2;
  localparam int INC_LOW_W = INC_USED_W / 2;
  localparam int INC_HIGH_W = INC_USED_W - INC_LOW_W;
  localparam int KEY_LOW_W = STIME_W / 2;

  typedef struct packed {
    logic                valid;
    logic [TX_SID_W-1:0] row;
    logic                flag;   // carried along with the row
    stime_t              base;   // schedule time of the sampled word
  } tag_t;

  // INPUT REGISTERS
  tag_t s0_tag_r;
  tod_t s0_target_r;
  tod_t s0_now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_tag_r.valid <= 1'b0;
    end else begin
      s0_tag_r.valid <= i_valid;
    end
    s0_tag_r.row  <= i_row;
    s0_tag_r.flag <= i_flag;
    s0_tag_r.base <= i_stime;
    s0_target_r   <= i_target;
    s0_now_r      <= i_now;
  end

  // DIFFERENCE
  // The nanoseconds are subtracted with and without the fraction's borrow at
  // once, so that the borrow only selects.
  tag_t              s1_tag_r;
  logic [ SEC_W-1:0] s1_sec_r;
  logic [    NS_W:0] s1_ns_r;  // signed
  logic [FRAC_W-1:0] s1_frac_r;
  logic [  FRAC_W:0] frac_diff;
  logic [    NS_W:0] ns_diff;
  logic [    NS_W:0] ns_diff_borrow;

  assign frac_diff      = {1'b0, s0_target_r.frac} - {1'b0, s0_now_r.frac};
  assign ns_diff        = {1'b0, s0_target_r.ns} - {1'b0, s0_now_r.ns};
  assign ns_diff_borrow = {1'b0, s0_target_r.ns} + {1'b1, ~s0_now_r.ns};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_tag_r.valid <= 1'b0;
    end else begin
      s1_tag_r.valid <= s0_tag_r.valid;
    end
    s1_tag_r.row  <= s0_tag_r.row;
    s1_tag_r.flag <= s0_tag_r.flag;
    s1_tag_r.base <= s0_tag_r.base;
    s1_sec_r      <= s0_target_r.sec - s0_now_r.sec;
    s1_ns_r       <= frac_diff[FRAC_W] ? ns_diff_borrow : ns_diff;
    s1_frac_r     <= frac_diff[FRAC_W-1:0];
  end

  // RANGE
  // Only a difference under one second either way is near or passed. The
  // nanoseconds of a neighbouring second are formed beside the seconds test.
  tag_t              s2_tag_r;
  logic              s2_near_r;
  logic              s2_passed_r;
  logic [DIFF_W-1:0] s2_diff_r;
  logic [  NS_W+1:0] ns_same;  // signed
  logic [  NS_W+1:0] ns_ahead;
  logic [  NS_W+1:0] ns_behind;
  logic [  NS_W+1:0] total_ns;
  logic              s1_far;
  logic              s1_behind;

  assign ns_same   = {s1_ns_r[NS_W], s1_ns_r};
  assign ns_ahead  = ns_same + {1'b0, NS_WRAP};
  assign ns_behind = ns_same - {1'b0, NS_WRAP};

  always_comb begin
    s1_far    = 1'b0;
    s1_behind = 1'b0;
    total_ns  = ns_same;
    if (s1_sec_r == 32'd1) begin
      total_ns = ns_ahead;
    end else if (s1_sec_r == '1) begin
      total_ns = ns_behind;
    end else if (s1_sec_r[SEC_W-1]) begin
      s1_behind = 1'b1;
    end else if (s1_sec_r != '0) begin
      s1_far = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_tag_r.valid <= 1'b0;
    end else begin
      s2_tag_r.valid <= s1_tag_r.valid;
    end
    s2_tag_r.row <= s1_tag_r.row;
    s2_tag_r.flag <= s1_tag_r.flag;
    s2_tag_r.base <= s1_tag_r.base;
    s2_passed_r <= s1_behind || total_ns[NS_W+1] || ((total_ns == '0) && (s1_frac_r == '0));
    s2_near_r <= !s1_far && (s1_behind || total_ns[NS_W+1] ||
        (total_ns <= (NS_W + 2)'(1 << NEAR_NS_W)));
    s2_diff_r <= {total_ns[NEAR_NS_W:0], s1_frac_r};
  end

  // ESTIMATE
  tag_t                s3_tag_r;
  logic                s3_near_r;
  logic [   ERR_W-1:0] s3_diff_r;
  logic [   COL_W-1:0] s3_est_r;
  logic [EST_IN_W-1:0] est_in;
  logic [SCALED_W-1:0] scaled;

  assign est_in = s2_diff_r[DIFF_W-1-:EST_IN_W];
  assign scaled = (SCALED_W'(est_in) << 4) + (SCALED_W'(est_in) << 3) + SCALED_W'(est_in) +
      SCALED_W'((1 << EST_SHIFT) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_tag_r.valid <= 1'b0;
    end else begin
      s3_tag_r.valid <= s2_tag_r.valid;
    end
    s3_tag_r.row <= s2_tag_r.row;
    s3_tag_r.flag <= s2_tag_r.flag;
    s3_tag_r.base <= s2_tag_r.base;
    s3_near_r <= s2_near_r;
    s3_diff_r <= s2_passed_r ? '0 : s2_diff_r[ERR_W-1:0];
    s3_est_r <= s2_passed_r ? '0 : COL_W'(scaled >> EST_SHIFT);
  end

  // INCREMENT
  // A running slew that speeds the time of day up is taken into the
  // increment, and a slowing one is left out, so that the column is never
  // later than the real one. The sum takes two cycles, low half first, as it
  // changes only by a host write or a slew.
  logic [    FRAC_W-1:0] slew;
  logic [INC_USED_W-1:0] slew_wide;
  logic [INC_USED_W-1:0] inc_wide;
  logic [   INC_LOW_W:0] inc_low_r;  // with its carry
  logic [INC_HIGH_W-1:0] inc_high_r;
  logic [INC_HIGH_W-1:0] slew_high_r;
  logic [INC_USED_W-1:0] increment_r;
  logic [     ERR_W-1:0] quarter;
  logic [           1:0] quarter_rest;  // the increment modulo 4
  wire                   unused_inc = ^i_inc_ns[INC_NS_W-1:INC_USED_W-FRAC_W];

  always_comb begin
    slew      = (i_slew_active && !i_slew_frac[FRAC_W-1]) ? i_slew_frac : '0;
    slew_wide = INC_USED_W'(slew);
    inc_wide  = {i_inc_ns[INC_USED_W-FRAC_W-1:0], i_inc_frac};
  end

  always_ff @(posedge i_clk) begin
    inc_low_r <= {1'b0, inc_wide[INC_LOW_W-1:0]} + {1'b0, slew_wide[INC_LOW_W-1:0]};
    inc_high_r <= inc_wide[INC_USED_W-1:INC_LOW_W];
    slew_high_r <= slew_wide[INC_USED_W-1:INC_LOW_W];
    increment_r <= {
      inc_high_r + slew_high_r + INC_HIGH_W'(inc_low_r[INC_LOW_W]), inc_low_r[INC_LOW_W-1:0]
    };
  end

  assign quarter      = increment_r[INC_USED_W-1:2];
  assign quarter_rest = increment_r[1:0];

  // PRODUCTS
  // Column c of the sampled word lies at c * Q + (c / 4) * R, where Q is the
  // increment's quarter and R its remainder. The column before it lies Q
  // earlier, or Q + R for the first column of a word. The quarter is cut into
  // three parts so that no product has a long carry chain.
  tag_t s4_tag_r;
  logic s4_near_r;
  logic [ERR_W-1:0] s4_diff_r;
  logic [COL_W-1:0] s4_est_r;
  logic [ERR_W-1:0] s4_part_r[PARTS];  // partial products in place
  logic [ERR_W-1:0] s4_rest_r;  // (c / 4) * R
  logic [ERR_W-1:0] s4_quarter_r;
  logic [1:0] s4_gap_rest_r;  // R for a first column, else 0
  logic [PRODUCT_W-1:0] product[PARTS];

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      product[part] = PRODUCT_W'(s3_est_r) * PRODUCT_W'(quarter[part*PART_W+:PART_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_tag_r.valid <= 1'b0;
    end else begin
      s4_tag_r.valid <= s3_tag_r.valid;
    end
    s4_tag_r.row <= s3_tag_r.row;
    s4_tag_r.flag <= s3_tag_r.flag;
    s4_tag_r.base <= s3_tag_r.base;
    s4_near_r <= s3_near_r;
    s4_diff_r <= s3_diff_r;
    s4_est_r <= s3_est_r;
    for (int part = 0; part < PARTS; part++) begin
      s4_part_r[part] <= ERR_W'(ERR_W'(product[part]) << (part * PART_W));
    end
    s4_rest_r     <= ERR_W'(s3_est_r[COL_W-1:2]) * ERR_W'(quarter_rest);
    s4_quarter_r  <= quarter;
    s4_gap_rest_r <= (s3_est_r[1:0] == 2'd0) ? quarter_rest : 2'd0;
  end

  // HALF SUMS
  // The column's distance from the target, and that of the column before, are
  // summed in two halves. The low halves give only their carries, as the
  // sign is all that is kept.
  tag_t              s5_tag_r;
  logic              s5_near_r;
  logic [ COL_W-1:0] s5_est_r;
  logic [ SUM_W-1:0] here_low;
  logic [ SUM_W-1:0] prev_low;
  logic [HALF_W-1:0] here_high;
  logic [HALF_W-1:0] prev_high;
  logic [ ERR_W-1:0] term_here       [6];  // column time less the target
  logic [ ERR_W-1:0] term_prev       [2];  // and less the gap before it
  logic [HALF_W-1:0] s5_here_high_r;
  logic [HALF_W-1:0] s5_prev_high_r;
  logic [       2:0] s5_here_carry_r;
  logic [       2:0] s5_prev_carry_r;

  always_comb begin
    term_here[0] = s4_part_r[0];
    term_here[1] = s4_part_r[1];
    term_here[2] = s4_part_r[2];
    term_here[3] = s4_rest_r;
    term_here[4] = ~s4_diff_r;
    term_here[5] = ERR_W'(1);
    term_prev[0] = ~s4_quarter_r;
    term_prev[1] = ERR_W'(1) - ERR_W'(s4_gap_rest_r);
    here_low     = '0;
    here_high    = '0;
    for (int term = 0; term < 6; term++) begin
      here_low  = here_low + SUM_W'(term_here[term][HALF_W-1:0]);
      here_high = here_high + term_here[term][ERR_W-1:HALF_W];
    end
    prev_low  = here_low;
    prev_high = here_high;
    for (int term = 0; term < 2; term++) begin
      prev_low  = prev_low + SUM_W'(term_prev[term][HALF_W-1:0]);
      prev_high = prev_high + term_prev[term][ERR_W-1:HALF_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_tag_r.valid <= 1'b0;
    end else begin
      s5_tag_r.valid <= s4_tag_r.valid;
    end
    s5_tag_r.row    <= s4_tag_r.row;
    s5_tag_r.flag   <= s4_tag_r.flag;
    s5_tag_r.base   <= s4_tag_r.base;
    s5_near_r       <= s4_near_r;
    s5_est_r        <= s4_est_r;
    s5_here_high_r  <= here_high;
    s5_prev_high_r  <= prev_high;
    s5_here_carry_r <= here_low[SUM_W-1:HALF_W];
    s5_prev_carry_r <= prev_low[SUM_W-1:HALF_W];
  end

  // CORRECTION
  // The column moves one later when it is before the target, and one earlier
  // when the column before is already at or after it. The low half of the
  // key is formed for all three at once.
  tag_t               s6_tag_r;
  logic               s6_near_r;
  logic [KEY_LOW_W:0] s6_key_low_r;  // with its carry
  logic [ HALF_W-1:0] here_sign;
  logic [ HALF_W-1:0] prev_sign;
  logic               s5_late;
  logic               s5_early;
  logic [KEY_LOW_W:0] key_low_same;
  logic [KEY_LOW_W:0] key_low_next;
  logic [KEY_LOW_W:0] key_low_before;

  always_comb begin
    here_sign = s5_here_high_r + HALF_W'(s5_here_carry_r);
    prev_sign = s5_prev_high_r + HALF_W'(s5_prev_carry_r);
    s5_late = here_sign[HALF_W-1];
    s5_early = (s5_est_r != '0) && !prev_sign[HALF_W-1];
    key_low_same = {1'b0, s5_tag_r.base[KEY_LOW_W-1:0]} + ((KEY_LOW_W + 1)'(s5_est_r) << 3);
    key_low_next = {1'b0, s5_tag_r.base[KEY_LOW_W-1:0]} + ((KEY_LOW_W + 1)'(s5_est_r + 1'b1) << 3);
    key_low_before = {1'b0, s5_tag_r.base[KEY_LOW_W-1:0]} +
        ((KEY_LOW_W + 1)'(s5_est_r - 1'b1) << 3);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_tag_r.valid <= 1'b0;
    end else begin
      s6_tag_r.valid <= s5_tag_r.valid;
    end
    s6_tag_r.row <= s5_tag_r.row;
    s6_tag_r.flag <= s5_tag_r.flag;
    s6_tag_r.base <= s5_tag_r.base;
    s6_near_r <= s5_near_r;
    if (s5_late) begin
      s6_key_low_r <= key_low_next;
    end else if (s5_early) begin
      s6_key_low_r <= key_low_before;
    end else begin
      s6_key_low_r <= key_low_same;
    end
  end

  // KEY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s6_tag_r.valid;
    end
    o_row <= s6_tag_r.row;
    o_flag <= s6_tag_r.flag;
    o_near <= s6_near_r;
    o_key <= {
      s6_tag_r.base[STIME_W-1:KEY_LOW_W] + (STIME_W - KEY_LOW_W)'(s6_key_low_r[KEY_LOW_W]),
      s6_key_low_r[KEY_LOW_W-1:0]
    };
  end

endmodule
