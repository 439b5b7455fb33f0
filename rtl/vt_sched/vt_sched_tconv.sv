// Schedule time of the first column at or after a time of day, over a pipeline.
module vt_sched_tconv
  import vt_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic    [TX_SID_W-1:0] i_row,
    input  logic                   i_flag,
    input  tod_t                   i_target,
    input  tod_t                   i_now,
    input  stime_t                 i_stime,
    input  logic    [INC_NS_W-1:0] i_inc_ns,
    input  logic    [  FRAC_W-1:0] i_inc_frac,
    input  logic                   i_slew_active,
    input  logic    [  FRAC_W-1:0] i_slew_frac,
    output logic                   o_valid,
    output logic    [TX_SID_W-1:0] o_row,
    output logic                   o_flag,
    output logic                   o_near,
    output stime_t                 o_key
);

  // The target counts as near once it is at most 4,096 ns ahead. The first
  // estimate takes the nominal 0.64 ns per column, and one column step either
  // way then makes it exact for any increment within 100 ppm of nominal.
  localparam int NEAR_NS_W = 12;
  localparam int DIFF_W = NEAR_NS_W + 1 + FRAC_W;  // up to 4,096 ns
  localparam int COL_W = 14;  // columns of 4,096 ns and the step beyond
  localparam int WORD_W = COL_W - 2;
  localparam int INC_W = INC_NS_W + FRAC_W;
  localparam int TIME_W = WORD_W + INC_W;
  localparam int EST_SHIFT = FRAC_W + 4;  // columns = ns * 25 / 16
  localparam logic [NS_W:0] NS_WRAP = {1'b0, NS_PER_SEC};

  typedef struct packed {
    logic                valid;
    logic [TX_SID_W-1:0] row;
    logic                flag;  // carried along with the row
    stime_t              base;  // schedule time of the sampled word
  } tag_t;

  // DIFFERENCE
  tag_t              s1_tag_r;
  logic [ SEC_W-1:0] s1_sec_r;
  logic [    NS_W:0] s1_ns_r;  // signed
  logic [FRAC_W-1:0] s1_frac_r;
  logic [  FRAC_W:0] frac_diff;

  assign frac_diff = {1'b0, i_target.frac} - {1'b0, i_now.frac};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_tag_r.valid <= 1'b0;
    end else begin
      s1_tag_r.valid <= i_valid;
    end
    s1_tag_r.row  <= i_row;
    s1_tag_r.flag <= i_flag;
    s1_tag_r.base <= i_stime;
    s1_sec_r      <= i_target.sec - i_now.sec;
    s1_ns_r       <= {1'b0, i_target.ns} - {1'b0, i_now.ns} - (NS_W + 1)'(frac_diff[FRAC_W]);
    s1_frac_r     <= frac_diff[FRAC_W-1:0];
  end

  // RANGE
  // Only a difference under one second either way is near or passed.
  tag_t                 s2_tag_r;
  logic                 s2_near_r;
  logic                 s2_passed_r;
  logic [   DIFF_W-1:0] s2_diff_r;
  logic [     NS_W+1:0] total_ns;  // signed
  logic                 s1_far;
  logic                 s1_behind;

  always_comb begin
    s1_far    = 1'b0;
    s1_behind = 1'b0;
    total_ns  = {s1_ns_r[NS_W], s1_ns_r};
    if (s1_sec_r == 32'd1) begin
      total_ns = {s1_ns_r[NS_W], s1_ns_r} + {1'b0, NS_WRAP};
    end else if (s1_sec_r == '1) begin
      total_ns = {s1_ns_r[NS_W], s1_ns_r} - {1'b0, NS_WRAP};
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
  tag_t                               s3_tag_r;
  logic                               s3_near_r;
  logic                               s3_passed_r;
  logic [DIFF_W-1:0]                  s3_diff_r;
  logic [     COL_W-1:0]              s3_est_r;
  logic [DIFF_W+EST_SHIFT-FRAC_W:0]   scaled;

  assign scaled = ((DIFF_W + EST_SHIFT - FRAC_W + 1)'(s2_diff_r) << 4) +
      ((DIFF_W + EST_SHIFT - FRAC_W + 1)'(s2_diff_r) << 3) +
      (DIFF_W + EST_SHIFT - FRAC_W + 1)'(s2_diff_r) +
      (DIFF_W + EST_SHIFT - FRAC_W + 1)'((64'd1 << EST_SHIFT) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_tag_r.valid <= 1'b0;
    end else begin
      s3_tag_r.valid <= s2_tag_r.valid;
    end
    s3_tag_r.row <= s2_tag_r.row;
    s3_tag_r.flag <= s2_tag_r.flag;
    s3_tag_r.base <= s2_tag_r.base;
    s3_near_r   <= s2_near_r;
    s3_passed_r <= s2_passed_r;
    s3_diff_r   <= s2_diff_r;
    s3_est_r    <= s2_passed_r ? '0 : COL_W'(scaled >> EST_SHIFT);
  end

  // WORD TIME
  // Time of the estimated column's word, measured from the sampled word, and
  // the offsets of the column and of the one before it inside the words. The
  // increment is registered here, as it changes only by a host write.
  tag_t                 s4_tag_r;
  logic                 s4_near_r;
  logic [   DIFF_W-1:0] s4_diff_r;
  logic [    COL_W-1:0] s4_est_r;
  logic [   TIME_W-1:0] s4_word_time_r;
  logic [   TIME_W-1:0] s4_here_r;  // offset of the column
  logic [   TIME_W-1:0] s4_prev_r;  // offset of the column before, modulo 2^TIME_W
  logic [    INC_W-1:0] increment_r;
  logic [   TIME_W-1:0] offset_r   [4];  // k quarters, for k = 0 to 3
  logic [   TIME_W-1:0] wrap_r;  // three quarters less the increment
  logic [    INC_W-1:0] increment;
  logic [   TIME_W-1:0] quarter;
  logic [          1:0] column;

  // A running slew that slows the time of day is taken into the increment, so
  // that the column is never early while it lasts. A slew that speeds it up
  // is left out, which can only make the column late.
  always_comb begin
    increment = {i_inc_ns, i_inc_frac};
    if (i_slew_active && i_slew_frac[FRAC_W-1]) begin
      increment = increment + {{INC_NS_W{1'b1}}, i_slew_frac};
    end
    quarter = TIME_W'(increment >> 2);
    column  = s3_est_r[1:0];
  end

  always_ff @(posedge i_clk) begin
    increment_r <= increment;
    offset_r[0] <= '0;
    offset_r[1] <= quarter;
    offset_r[2] <= quarter << 1;
    offset_r[3] <= (quarter << 1) + quarter;
    wrap_r      <= (quarter << 1) + quarter - TIME_W'(increment);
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
    s4_near_r      <= s3_near_r;
    s4_diff_r      <= s3_passed_r ? '0 : s3_diff_r;
    s4_est_r       <= s3_est_r;
    s4_word_time_r <= TIME_W'(s3_est_r[COL_W-1:2]) * TIME_W'(increment_r);
    s4_here_r      <= offset_r[column];
    s4_prev_r      <= (column == 2'd0) ? wrap_r : offset_r[column-2'd1];
  end

  // COLUMN TIMES
  tag_t                 s5_tag_r;
  logic                 s5_near_r;
  logic [   DIFF_W-1:0] s5_diff_r;
  logic [    COL_W-1:0] s5_est_r;
  logic [   TIME_W-1:0] s5_here_r;
  logic [   TIME_W-1:0] s5_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_tag_r.valid <= 1'b0;
    end else begin
      s5_tag_r.valid <= s4_tag_r.valid;
    end
    s5_tag_r.row <= s4_tag_r.row;
    s5_tag_r.flag <= s4_tag_r.flag;
    s5_tag_r.base <= s4_tag_r.base;
    s5_near_r <= s4_near_r;
    s5_diff_r <= s4_diff_r;
    s5_est_r  <= s4_est_r;
    s5_here_r <= s4_word_time_r + s4_here_r;
    s5_prev_r <= s4_word_time_r + s4_prev_r;
  end

  // CORRECTION
  tag_t             s6_tag_r;
  logic             s6_near_r;
  logic [COL_W-1:0] s6_est_r;
  logic             s6_late_r;  // the estimate is before the target
  logic             s6_early_r;  // the column before is already at or after it

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_tag_r.valid <= 1'b0;
    end else begin
      s6_tag_r.valid <= s5_tag_r.valid;
    end
    s6_tag_r.row <= s5_tag_r.row;
    s6_tag_r.flag <= s5_tag_r.flag;
    s6_tag_r.base <= s5_tag_r.base;
    s6_near_r  <= s5_near_r;
    s6_est_r   <= s5_est_r;
    s6_late_r  <= (s5_here_r < TIME_W'(s5_diff_r));
    s6_early_r <= (s5_est_r != '0) && (s5_prev_r >= TIME_W'(s5_diff_r));
  end

  // KEY
  logic [COL_W-1:0] exact;

  always_comb begin
    exact = s6_est_r;
    if (s6_late_r) begin
      exact = s6_est_r + 1'b1;
    end else if (s6_early_r) begin
      exact = s6_est_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s6_tag_r.valid;
    end
    o_row  <= s6_tag_r.row;
    o_flag <= s6_tag_r.flag;
    o_near <= s6_near_r;
    o_key  <= s6_tag_r.base + (STIME_W'(exact) << 3);
  end

endmodule
