// One skip search unit: the skipped key indices of one stream by shift-and-subtract in time of day.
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
    output logic [  SKIP_W-1:0] o_count,   // indices skipped, saturating
    input  logic                i_ack
);

  // With D = limit - first, the indices first + i * period for i = 0 to
  // ceil(D / period) - 1 are skipped. The quotient q = floor((D - 1) / period)
  // is found by doubling the period up to the difference and then halving it
  // back, one step a cycle. The last skipped key is first + q * period, which
  // is limit - 1 - rem. Seconds are two bits wider than time of day, so the
  // doubled period never overflows.
  localparam int WSEC_W = SEC_W + 2;
  localparam int STEP_W = 7;  // doublings: up to 2^96 periods
  localparam int QUOT_W = SKIP_W + 1;
  localparam logic [NS_W-1:0] HALF_SEC_NS = 32'd500_000_000;

  typedef struct packed {
    logic [WSEC_W-1:0] sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } wide_t;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_DIFF,  // limit less one fraction unit, less the first key
    DIV_UP,    // compare and double
    DIV_DOWN,  // compare, subtract and halve
    DIV_LAST,  // limit less one, less the remainder
    DIV_DONE
  } div_state_e;

  div_state_e                state_r;
  logic       [TX_SID_W-1:0] stream_r;
  wide_t                     low_r;  // limit less one fraction unit
  wide_t                     first_r;
  wide_t                     rest_r;  // difference, then remainder
  wide_t                     step_r;  // period times 2^index
  wide_t                     double_r;  // period times 2^(index + 1)
  logic       [  STEP_W-1:0] index_r;
  logic       [  QUOT_W-1:0] quot_r;
  logic                      over_r;  // a quotient bit at or above QUOT_W

  // SUBTRACTER
  // Carry-select over the three fields, so that one subtraction and the
  // state update fit in a cycle: every field is formed with and without the
  // borrow in, and the borrows pick from the bottom up.
  function automatic wide_t widen(input tod_t value);
    return '{sec: WSEC_W'(value.sec), ns: value.ns, frac: value.frac};
  endfunction

  function automatic logic [WSEC_W+NS_W+FRAC_W:0] wide_sub(input wide_t a, input wide_t b);
    logic  [FRAC_W:0] frac;
    logic  [NS_W+1:0] ns_plain;
    logic  [NS_W+1:0] ns_borrow;
    logic  [NS_W-1:0] ns_plain_wrap;
    logic  [NS_W-1:0] ns_borrow_wrap;
    logic  [WSEC_W:0] sec_plain;
    logic  [WSEC_W:0] sec_borrow;
    logic  [NS_W+1:0] ns;
    logic  [NS_W-1:0] ns_wrap;
    logic             ns_neg;
    wide_t            diff;
    logic             neg;
    frac           = {1'b0, a.frac} - {1'b0, b.frac};
    ns_plain       = {2'b00, a.ns} - {2'b00, b.ns};
    ns_borrow      = {2'b00, a.ns} - {2'b00, b.ns} - 1'b1;
    ns_plain_wrap  = a.ns - b.ns + NS_PER_SEC;
    ns_borrow_wrap = a.ns - b.ns - 1'b1 + NS_PER_SEC;
    sec_plain      = {1'b0, a.sec} - {1'b0, b.sec};
    sec_borrow     = {1'b0, a.sec} - {1'b0, b.sec} - 1'b1;
    ns             = frac[FRAC_W] ? ns_borrow : ns_plain;
    ns_wrap        = frac[FRAC_W] ? ns_borrow_wrap : ns_plain_wrap;
    ns_neg         = ns[NS_W+1];
    diff.frac      = frac[FRAC_W-1:0];
    diff.ns        = ns_neg ? ns_wrap : ns[NS_W-1:0];
    diff.sec       = ns_neg ? sec_borrow[WSEC_W-1:0] : sec_plain[WSEC_W-1:0];
    neg            = ns_neg ? sec_borrow[WSEC_W] : sec_plain[WSEC_W];
    return {neg, diff};
  endfunction

  function automatic wide_t twice(input wide_t value);
    wide_t            result;
    logic  [  NS_W:0] ns;
    logic  [NS_W+1:0] ns_wrap;
    result.frac = {value.frac[FRAC_W-2:0], 1'b0};
    ns          = {value.ns, value.frac[FRAC_W-1]};
    ns_wrap     = {1'b0, ns} - {2'b00, NS_PER_SEC};
    if (!ns_wrap[NS_W+1]) begin
      result.ns  = ns_wrap[NS_W-1:0];
      result.sec = {value.sec[WSEC_W-2:0], 1'b1};
    end else begin
      result.ns  = ns[NS_W-1:0];
      result.sec = {value.sec[WSEC_W-2:0], 1'b0};
    end
    return result;
  endfunction

  function automatic wide_t half(input wide_t value);
    wide_t result;
    result.sec  = {1'b0, value.sec[WSEC_W-1:1]};
    result.ns   = {1'b0, value.ns[NS_W-1:1]} + (value.sec[0] ? HALF_SEC_NS : '0);
    result.frac = {value.ns[0], value.frac[FRAC_W-1:1]};
    return result;
  endfunction

  // OPERANDS
  wide_t sub_a;
  wide_t sub_b;
  wide_t sub_diff;
  logic  sub_neg;

  always_comb begin
    case (state_r)
      DIV_DIFF: begin
        sub_a = low_r;
        sub_b = first_r;
      end
      DIV_UP: begin
        sub_a = rest_r;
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
    {sub_neg, sub_diff} = wide_sub(sub_a, sub_b);
  end

  // SEQUENCE
  logic grow;  // the doubled period still fits

  assign grow = !sub_neg && (index_r != {STEP_W{1'b1}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DIV_IDLE;
    end else begin
      case (state_r)
        DIV_IDLE: begin
          if (i_valid) begin
            state_r <= DIV_DIFF;
          end
        end
        DIV_DIFF: begin
          state_r <= DIV_UP;
        end
        DIV_UP: begin
          if (!grow) begin
            state_r <= DIV_DOWN;
          end
        end
        DIV_DOWN: begin
          if (index_r == '0) begin
            state_r <= DIV_LAST;
          end
        end
        DIV_LAST: begin
          state_r <= DIV_DONE;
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

  // DATA
  localparam wide_t ONE_UNIT = '{sec: '0, ns: '0, frac: FRAC_W'(1)};

  wide_t limit_low;
  logic  limit_neg;

  always_comb begin
    {limit_neg, limit_low} = wide_sub(widen(i_limit), ONE_UNIT);
  end

  wire unused_limit_neg = limit_neg;

  always_ff @(posedge i_clk) begin
    case (state_r)
      DIV_IDLE: begin
        stream_r <= i_stream;
        low_r <= '{
            sec: WSEC_W'(limit_low.sec[SEC_W-1:0]),
            ns: limit_low.ns,
            frac: limit_low.frac
        };
        first_r <= widen(i_first);
        step_r <= widen(i_period);
        double_r <= twice(widen(i_period));
        index_r <= '0;
        quot_r <= '0;
        over_r <= 1'b0;
      end
      DIV_DIFF: begin
        // Seconds wrap modulo 2^32 like the key order.
        rest_r     <= sub_diff;
        rest_r.sec <= WSEC_W'(sub_diff.sec[SEC_W-1:0]);
      end
      DIV_UP: begin
        if (grow) begin
          step_r   <= double_r;
          double_r <= twice(double_r);
          index_r  <= index_r + 1'b1;
        end
      end
      DIV_DOWN: begin
        if (!sub_neg) begin
          rest_r <= sub_diff;
          if (index_r < STEP_W'(QUOT_W)) begin
            quot_r[index_r[$clog2(QUOT_W)-1:0]] <= 1'b1;
          end else begin
            over_r <= 1'b1;
          end
        end
        step_r  <= half(step_r);
        index_r <= index_r - 1'b1;
      end
      DIV_LAST: begin
        low_r <= sub_diff;
      end
      default: begin
      end
    endcase
  end

  // RESULT
  // The count is q + 1, held at its largest value once q reaches it.
  logic [QUOT_W-1:0] count_full;

  assign count_full = quot_r + 1'b1;
  assign o_idle     = (state_r == DIV_IDLE);
  assign o_valid    = (state_r == DIV_DONE);
  assign o_stream   = stream_r;
  assign o_last     = '{sec: low_r.sec[SEC_W-1:0], ns: low_r.ns, frac: low_r.frac};
  assign o_count    = (over_r || (count_full[QUOT_W-1:SKIP_W] != '0)) ? '1 : count_full[SKIP_W-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_idle)
  else $error("vt_sched_abs_div: job while busy");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DIV_DIFF) |-> !sub_diff.sec[SEC_W-1])
  else $error("vt_sched_abs_div: first key not within 2^31 s before the limit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |-> o_valid)
  else $error("vt_sched_abs_div: result taken before it is ready");
`endif

endmodule
