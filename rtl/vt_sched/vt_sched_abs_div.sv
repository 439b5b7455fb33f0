// Skipped key indices of one absolute-time stream, by shift-and-subtract in time-of-day units.
module vt_sched_abs_div
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic [TX_SID_W-1:0] i_stream,
    input  tod_t                i_first,   // first candidate key, earlier than i_limit
    input  tod_t                i_period,
    input  tod_t                i_limit,
    output logic                o_idle,
    output logic                o_valid,
    output logic [TX_SID_W-1:0] o_stream,
    output tod_t                o_last,    // key of the last index skipped
    output logic [  SKIP_W-1:0] o_count,   // indices skipped, wrapping
    input  logic                i_ack
);

  // With D = limit - first, the indices first + i * period for i = 0 to
  // ceil(D / period) - 1 are skipped. The quotient q = floor((D - 1) / period)
  // is found by doubling the period up to the difference and then halving it
  // back, one step per two cycles. The last skipped key is first + q * period,
  // which is limit - 1 - rem. Seconds are two bits wider than time of day, so
  // the doubled period never overflows.
  localparam int WSEC_W = SEC_W + 2;
  localparam int STEP_W = 7;  // doublings: up to 2^96 periods
  localparam logic [NS_W-1:0] HALF_SEC_NS = 32'd500_000_000;

  typedef struct packed {
    logic [WSEC_W-1:0] sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } wide_t;

  typedef enum logic [3:0] {
    DIV_IDLE,
    DIV_LIMIT,   // limit less one fraction unit
    DIV_DIFF,    // less the first key
    DIV_DOUBLE,
    DIV_UP,      // compare the doubled period
    DIV_DOWN,    // compare and subtract the period
    DIV_HALVE,
    DIV_LAST,    // limit less one, less the remainder
    DIV_DONE
  } div_state_e;

  div_state_e                state_r;
  logic       [TX_SID_W-1:0] stream_r;
  wide_t                     low_r;  // limit less one fraction unit
  wide_t                     first_r;
  wide_t                     rest_r;  // difference, then remainder
  wide_t                     step_r;  // period times 2^index
  wide_t                     double_r;
  logic       [  STEP_W-1:0] index_r;
  logic       [  SKIP_W-1:0] quot_r;
  logic                      sub_wait_r;  // operands were set last cycle

  // SHARED SUBTRACTER
  // One cycle forms the carry-select terms, the next picks the difference and
  // its sign.
  wide_t                     sub_a;
  wide_t                     sub_b;
  logic       [    FRAC_W:0] frac_d_r;
  logic       [    NS_W+1:0] ns_plain_r;
  logic       [    NS_W+1:0] ns_borrow_r;
  logic       [    NS_W-1:0] ns_plain_wrap_r;
  logic       [    NS_W-1:0] ns_borrow_wrap_r;
  logic       [    WSEC_W:0] sec_plain_r;
  logic       [    WSEC_W:0] sec_borrow_r;
  wide_t                     sub_diff;
  logic                      sub_neg;

  always_comb begin
    sub_a = rest_r;
    sub_b = step_r;
    case (state_r)
      DIV_LIMIT: begin
        sub_a = low_r;
        sub_b = '{sec: '0, ns: '0, frac: FRAC_W'(1)};
      end
      DIV_DIFF: begin
        sub_a = low_r;
        sub_b = first_r;
      end
      DIV_UP: begin
        sub_b = double_r;
      end
      DIV_LAST: begin
        sub_a = low_r;
        sub_b = rest_r;
      end
      default: begin
        sub_a = rest_r;
        sub_b = step_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    frac_d_r         <= {1'b0, sub_a.frac} - {1'b0, sub_b.frac};
    ns_plain_r       <= {2'b00, sub_a.ns} - {2'b00, sub_b.ns};
    ns_borrow_r      <= {2'b00, sub_a.ns} - {2'b00, sub_b.ns} - 1'b1;
    ns_plain_wrap_r  <= sub_a.ns - sub_b.ns + NS_PER_SEC;
    ns_borrow_wrap_r <= sub_a.ns - sub_b.ns - 1'b1 + NS_PER_SEC;
    sec_plain_r      <= {1'b0, sub_a.sec} - {1'b0, sub_b.sec};
    sec_borrow_r     <= {1'b0, sub_a.sec} - {1'b0, sub_b.sec} - 1'b1;
  end

  always_comb begin
    logic [NS_W+1:0] ns;
    logic [NS_W-1:0] ns_wrap;
    logic            borrow;
    ns            = frac_d_r[FRAC_W] ? ns_borrow_r : ns_plain_r;
    ns_wrap       = frac_d_r[FRAC_W] ? ns_borrow_wrap_r : ns_plain_wrap_r;
    borrow        = ns[NS_W+1];
    sub_diff.frac = frac_d_r[FRAC_W-1:0];
    sub_diff.ns   = borrow ? ns_wrap : ns[NS_W-1:0];
    sub_diff.sec  = borrow ? sec_borrow_r[WSEC_W-1:0] : sec_plain_r[WSEC_W-1:0];
    sub_neg       = borrow ? sec_borrow_r[WSEC_W] : sec_plain_r[WSEC_W];
  end

  // DOUBLE AND HALVE
  wide_t            doubled;
  wide_t            halved;
  logic  [  NS_W:0] ns_twice;
  logic  [NS_W+1:0] ns_twice_wrap;

  always_comb begin
    doubled.frac  = {step_r.frac[FRAC_W-2:0], 1'b0};
    ns_twice      = {step_r.ns, step_r.frac[FRAC_W-1]};
    ns_twice_wrap = {1'b0, ns_twice} - {2'b00, NS_PER_SEC};
    if (!ns_twice_wrap[NS_W+1]) begin
      doubled.ns  = ns_twice_wrap[NS_W-1:0];
      doubled.sec = {step_r.sec[WSEC_W-2:0], 1'b1};
    end else begin
      doubled.ns  = ns_twice[NS_W-1:0];
      doubled.sec = {step_r.sec[WSEC_W-2:0], 1'b0};
    end

    halved.sec  = {1'b0, step_r.sec[WSEC_W-1:1]};
    halved.ns   = {1'b0, step_r.ns[NS_W-1:1]} + (step_r.sec[0] ? HALF_SEC_NS : '0);
    halved.frac = {step_r.ns[0], step_r.frac[FRAC_W-1:1]};
  end

  // SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= DIV_IDLE;
      sub_wait_r <= 1'b0;
    end else begin
      sub_wait_r <= 1'b0;
      case (state_r)
        DIV_IDLE: begin
          if (i_valid) begin
            state_r    <= DIV_LIMIT;
            sub_wait_r <= 1'b1;
          end
        end
        DIV_LIMIT: begin
          if (!sub_wait_r) begin
            state_r    <= DIV_DIFF;
            sub_wait_r <= 1'b1;
          end
        end
        DIV_DIFF: begin
          if (!sub_wait_r) begin
            state_r <= DIV_DOUBLE;
          end
        end
        DIV_DOUBLE: begin
          state_r    <= DIV_UP;
          sub_wait_r <= 1'b1;
        end
        DIV_UP: begin
          if (!sub_wait_r) begin
            if (!sub_neg && (index_r != {STEP_W{1'b1}})) begin
              state_r <= DIV_DOUBLE;
            end else begin
              state_r    <= DIV_DOWN;
              sub_wait_r <= 1'b1;
            end
          end
        end
        DIV_DOWN: begin
          if (!sub_wait_r) begin
            if (index_r == '0) begin
              state_r    <= DIV_LAST;
              sub_wait_r <= 1'b1;
            end else begin
              state_r <= DIV_HALVE;
            end
          end
        end
        DIV_HALVE: begin
          state_r    <= DIV_DOWN;
          sub_wait_r <= 1'b1;
        end
        DIV_LAST: begin
          if (!sub_wait_r) begin
            state_r <= DIV_DONE;
          end
        end
        DIV_DONE: begin
          if (i_ack) begin
            state_r <= DIV_IDLE;
          end
        end
        default: begin
          state_r <= DIV_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      DIV_IDLE: begin
        stream_r <= i_stream;
        low_r    <= '{sec: WSEC_W'(i_limit.sec), ns: i_limit.ns, frac: i_limit.frac};
        first_r  <= '{sec: WSEC_W'(i_first.sec), ns: i_first.ns, frac: i_first.frac};
        step_r   <= '{sec: WSEC_W'(i_period.sec), ns: i_period.ns, frac: i_period.frac};
        index_r  <= '0;
        quot_r   <= '0;
      end
      DIV_LIMIT: begin
        if (!sub_wait_r) begin
          low_r     <= sub_diff;
          low_r.sec <= WSEC_W'(sub_diff.sec[SEC_W-1:0]);
        end
      end
      DIV_DIFF: begin
        if (!sub_wait_r) begin
          rest_r     <= sub_diff;
          rest_r.sec <= WSEC_W'(sub_diff.sec[SEC_W-1:0]);
        end
      end
      DIV_DOUBLE: begin
        double_r <= doubled;
      end
      DIV_UP: begin
        if (!sub_wait_r && !sub_neg && (index_r != {STEP_W{1'b1}})) begin
          step_r  <= double_r;
          index_r <= index_r + 1'b1;
        end
      end
      DIV_DOWN: begin
        if (!sub_wait_r && !sub_neg) begin
          rest_r <= sub_diff;
          if (index_r < STEP_W'(SKIP_W)) begin
            quot_r[index_r[$clog2(SKIP_W)-1:0]] <= 1'b1;
          end
        end
      end
      DIV_HALVE: begin
        step_r  <= halved;
        index_r <= index_r - 1'b1;
      end
      DIV_LAST: begin
        if (!sub_wait_r) begin
          low_r <= sub_diff;
        end
      end
      default: begin
      end
    endcase
  end

  assign o_idle   = (state_r == DIV_IDLE);
  assign o_valid  = (state_r == DIV_DONE);
  assign o_stream = stream_r;
  assign o_last   = '{sec: low_r.sec[SEC_W-1:0], ns: low_r.ns, frac: low_r.frac};
  assign o_count  = quot_r + 1'b1;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_idle)
  else $error("vt_sched_abs_div: job while busy");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DIV_DIFF) && !sub_wait_r |-> !sub_neg)
  else $error("vt_sched_abs_div: first key not before the limit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == DIV_HALVE) |-> (index_r != '0))
  else $error("vt_sched_abs_div: halved past the period");
`endif

endmodule
