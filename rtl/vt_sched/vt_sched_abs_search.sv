// Skip search units side by side, with one result a cycle handed on in turn.
module vt_sched_abs_search
  import vt_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter  int UNITS  = 16,
    localparam int UNIT_W = $clog2(UNITS),
    localparam int FREE_W = $clog2(UNITS + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic [TX_SID_W-1:0] i_stream,
    input  tod_t                i_first,
    input  tod_t                i_period,
    input  tod_t                i_limit,
    output logic [  FREE_W-1:0] o_free,    // idle units
    output logic                o_valid,
    output logic [TX_SID_W-1:0] o_stream,
    output tod_t                o_last,
    output logic [  SKIP_W-1:0] o_count,
    input  logic                i_ack
);

  // UNITS
  logic [   UNITS-1:0] unit_idle;
  logic [   UNITS-1:0] unit_start;
  logic [   UNITS-1:0] unit_done;
  logic [   UNITS-1:0] unit_ack;
  logic [TX_SID_W-1:0] unit_stream[UNITS];
  tod_t                unit_last  [UNITS];
  logic [  SKIP_W-1:0] unit_count [UNITS];

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    vt_sched_abs_div u_div (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (unit_start[unit]),
        .i_stream(i_stream),
        .i_first (i_first),
        .i_period(i_period),
        .i_limit (i_limit),
        .o_idle  (unit_idle[unit]),
        .o_valid (unit_done[unit]),
        .o_stream(unit_stream[unit]),
        .o_last  (unit_last[unit]),
        .o_count (unit_count[unit]),
        .i_ack   (unit_ack[unit])
    );
  end

  // START ON THE LOWEST IDLE UNIT
  always_comb begin
    unit_start = '0;
    o_free     = '0;
    for (int unit = UNITS - 1; unit >= 0; unit--) begin
      if (unit_idle[unit]) begin
        unit_start = '0;
        unit_start[unit] = i_valid;
      end
    end
    for (int unit = 0; unit < UNITS; unit++) begin
      o_free = o_free + FREE_W'(unit_idle[unit]);
    end
  end

  // RESULT IN TURN
  logic                result_valid_r;
  logic [TX_SID_W-1:0] result_stream_r;
  tod_t                result_last_r;
  logic [  SKIP_W-1:0] result_count_r;
  logic [  UNIT_W-1:0] turn_r;  // unit served first
  logic                take;
  logic [  UNIT_W-1:0] take_unit;

  always_comb begin
    take      = 1'b0;
    take_unit = '0;
    for (int offset = UNITS - 1; offset >= 0; offset--) begin
      if (unit_done[UNIT_W'(turn_r+UNIT_W'(offset))]) begin
        take      = 1'b1;
        take_unit = UNIT_W'(turn_r + UNIT_W'(offset));
      end
    end
    take                = take && (!result_valid_r || i_ack);
    unit_ack            = '0;
    unit_ack[take_unit] = take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      turn_r         <= '0;
    end else begin
      if (take) begin
        result_valid_r <= 1'b1;
        turn_r         <= take_unit + 1'b1;
      end else if (i_ack) begin
        result_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      result_stream_r <= unit_stream[take_unit];
      result_last_r   <= unit_last[take_unit];
      result_count_r  <= unit_count[take_unit];
    end
  end

  assign o_valid  = result_valid_r;
  assign o_stream = result_stream_r;
  assign o_last   = result_last_r;
  assign o_count  = result_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (unit_idle != '0))
  else $error("vt_sched_abs_search: search with every unit busy");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |-> o_valid)
  else $error("vt_sched_abs_search: result taken before it is ready");
`endif

endmodule
