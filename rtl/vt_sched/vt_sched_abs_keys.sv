// Key pipeline of the absolute-time streams: next key, stop and skip limit.
module vt_sched_abs_keys
  import vt_pkg::*;
  import vt_sched_pkg::*;
  import vt_sched_abs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input tod_t i_tod,
    // Rows of the active bank
    input logic i_cfg_write,
    input logic [TX_SID_W-1:0] i_cfg_stream,
    input abs_cfg_t i_cfg,
    // Operation
    input logic i_fetch,  // configuration read for the chosen stream, issued or not
    input logic i_issue,
    input logic [TX_SID_W-1:0] i_issue_stream,
    output logic [TX_SID_W-1:0] o_read_stream,  // stream state read one cycle after the issue
    input key_state_e i_read_op,
    input tod_t i_read_tkey,
    input logic i_read_limited,
    input kind_e i_read_kind,
    output logic [2:0] o_limited_count,  // operations in flight that may start a search
    // Stage 4
    output logic o_valid,
    output logic [TX_SID_W-1:0] o_stream,
    output key_state_e o_op,
    output tod_t o_key,
    output tod_t o_limit,
    output tod_t o_period,
    output kind_e o_kind,
    output logic o_stop,  // at or after STOP
    output logic o_skip  // before the skip limit
);

  // Stage 0 holds the pick, stage 1 reads the stream, stage 2 forms the sum,
  // stage 3 picks the new key and stage 4 holds its comparisons with STOP and
  // the skip limit.
  localparam logic [NS_W-1:0] SKIP_NS = 32'd2400;
  localparam logic [NS_W-1:0] RELOAD_NS = 32'd1000;

  // SKIP LIMITS
  // A START earlier than T + 2,400 ns, or a reloaded key earlier than
  // T + 1,000 ns, starts a search that skips the keys before T + 2,400 ns.
  // A reloaded key beyond that is placed in time as it is.
  tod_t              skip_limit_r;  // T + 2,400 ns
  tod_t              reload_limit_r;  // T + 1,000 ns
  logic [  NS_W-1:0] skip_ns_r;
  logic [  NS_W+1:0] skip_wrap_r;
  logic [  NS_W-1:0] reload_ns_r;
  logic [  NS_W+1:0] reload_wrap_r;
  logic [ SEC_W-1:0] limit_sec_r;
  logic [FRAC_W-1:0] limit_frac_r;

  always_ff @(posedge i_clk) begin
    limit_sec_r         <= i_tod.sec;
    limit_frac_r        <= i_tod.frac;
    skip_ns_r           <= i_tod.ns + SKIP_NS;
    skip_wrap_r         <= {2'b00, i_tod.ns} + (NS_W + 2)'(SKIP_NS) - {2'b00, NS_PER_SEC};
    reload_ns_r         <= i_tod.ns + RELOAD_NS;
    reload_wrap_r       <= {2'b00, i_tod.ns} + (NS_W + 2)'(RELOAD_NS) - {2'b00, NS_PER_SEC};
    skip_limit_r.frac   <= limit_frac_r;
    reload_limit_r.frac <= limit_frac_r;
    if (!skip_wrap_r[NS_W+1]) begin
      skip_limit_r.ns  <= skip_wrap_r[NS_W-1:0];
      skip_limit_r.sec <= limit_sec_r + 1'b1;
    end else begin
      skip_limit_r.ns  <= skip_ns_r;
      skip_limit_r.sec <= limit_sec_r;
    end
    if (!reload_wrap_r[NS_W+1]) begin
      reload_limit_r.ns  <= reload_wrap_r[NS_W-1:0];
      reload_limit_r.sec <= limit_sec_r + 1'b1;
    end else begin
      reload_limit_r.ns  <= reload_ns_r;
      reload_limit_r.sec <= limit_sec_r;
    end
  end

  // CONFIGURATION CACHE
  logic [$bits(abs_cfg_t)-1:0] cfg_rdata;

  vt_ram_1r1w #(
      .WIDTH($bits(abs_cfg_t)),
      .DEPTH(TX_STREAMS)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_cfg_write),
      .i_waddr(i_cfg_stream),
      .i_wdata(i_cfg),
      .i_re   (i_fetch),
      .i_raddr(i_issue_stream),
      .o_rdata(cfg_rdata)
  );

  // STAGE 0
  logic                s0_valid_r;
  logic [TX_SID_W-1:0] s0_stream_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= i_issue;
    end
    s0_stream_r <= i_issue_stream;
  end

  assign o_read_stream = s0_stream_r;

  // STAGE 1
  logic                      s1_valid_r;
  logic       [TX_SID_W-1:0] s1_stream_r;
  key_state_e                s1_op_r;
  tod_t                      s1_tkey_r;
  logic                      s1_limited_r;
  kind_e                     s1_kind_r;
  abs_cfg_t                  s1_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
    s1_stream_r  <= s0_stream_r;
    s1_op_r      <= i_read_op;
    s1_tkey_r    <= i_read_tkey;
    s1_limited_r <= i_read_limited;
    s1_kind_r    <= i_read_kind;
    s1_cfg_r     <= abs_cfg_t'(cfg_rdata);
  end

  // STAGE 2
  logic                      s2_valid_r;
  logic       [TX_SID_W-1:0] s2_stream_r;
  key_state_e                s2_op_r;
  tod_t                      s2_tkey_r;
  logic                      s2_limited_r;
  kind_e                     s2_kind_r;
  abs_cfg_t                  s2_cfg_r;
  tod_sum_t                  s2_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
    s2_stream_r  <= s1_stream_r;
    s2_op_r      <= s1_op_r;
    s2_tkey_r    <= s1_tkey_r;
    s2_limited_r <= s1_limited_r;
    s2_kind_r    <= s1_kind_r;
    s2_cfg_r     <= s1_cfg_r;
    s2_sum_r     <= tod_sum_terms(s1_tkey_r, s1_cfg_r.period);
  end

  wire                       unused_s2_mode = s2_cfg_r.absolute ^ s2_cfg_r.start_at;

  // STAGE 3
  logic                      s3_valid_r;
  logic       [TX_SID_W-1:0] s3_stream_r;
  key_state_e                s3_op_r;
  tod_t                      s3_key_r;
  logic                      s3_limited_r;
  kind_e                     s3_kind_r;
  tod_t                      s3_period_r;
  tod_t                      s3_stop_r;
  logic                      s3_stop_at_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
    s3_stream_r  <= s2_stream_r;
    s3_op_r      <= s2_op_r;
    s3_limited_r <= s2_limited_r;
    s3_kind_r    <= s2_kind_r;
    s3_period_r  <= s2_cfg_r.period;
    s3_stop_r    <= s2_cfg_r.stop;
    s3_stop_at_r <= s2_cfg_r.stop_at;
    case (s2_op_r)
      KEY_INIT:    s3_key_r <= s2_cfg_r.start;
      KEY_ADVANCE: s3_key_r <= tod_sum_pick(s2_sum_r);
      default:     s3_key_r <= s2_tkey_r;
    endcase
  end

  // STAGE 4
  logic s3_before_skip;
  logic s3_before_reload;

  assign s3_before_skip   = tod_earlier(s3_key_r, skip_limit_r);
  assign s3_before_reload = tod_earlier(s3_key_r, reload_limit_r);

  logic                      s4_valid_r;
  logic       [TX_SID_W-1:0] s4_stream_r;
  key_state_e                s4_op_r;
  tod_t                      s4_key_r;
  tod_t                      s4_limit_r;
  tod_t                      s4_period_r;
  logic                      s4_limited_r;
  kind_e                     s4_kind_r;
  logic                      s4_stop_r;
  logic                      s4_skip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
    s4_stream_r <= s3_stream_r;
    s4_op_r <= s3_op_r;
    s4_key_r <= s3_key_r;
    s4_kind_r <= s3_kind_r;
    s4_period_r <= s3_period_r;
    s4_limited_r <= s3_limited_r;
    s4_limit_r <= skip_limit_r;
    s4_stop_r <= (s3_kind_r == KIND_ABSOLUTE) && s3_stop_at_r && !tod_earlier(s3_key_r, s3_stop_r);
    s4_skip_r <= s3_limited_r && ((s3_op_r == KEY_ADVANCE) ? s3_before_reload : s3_before_skip);
  end

  assign o_valid = s4_valid_r;
  assign o_stream = s4_stream_r;
  assign o_op = s4_op_r;
  assign o_key = s4_key_r;
  assign o_limit = s4_limit_r;
  assign o_period = s4_period_r;
  assign o_kind = s4_kind_r;
  assign o_stop = s4_stop_r;
  assign o_skip = s4_skip_r;

  // SEARCH CREDIT
  assign o_limited_count = 3'(s0_valid_r && i_read_limited) + 3'(s1_valid_r && s1_limited_r) +
      3'(s2_valid_r && s2_limited_r) + 3'(s3_valid_r && s3_limited_r) +
      3'(s4_valid_r && s4_limited_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r && s4_skip_r |-> tod_earlier(
      s4_key_r, s4_limit_r
  ))
  else $error("vt_sched_abs_keys: skip of a key at or after its limit");
`endif

endmodule
