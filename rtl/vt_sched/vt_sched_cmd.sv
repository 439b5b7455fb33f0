// Stream command queue, with the first key of a start fixed at arrival.
module vt_sched_cmd
  import vt_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  stime_t                              i_stime,
    input  stream_cmd_t                         i_cmd,
    output logic                                o_valid,
    output cmd_t                                o_cmd,
    input  logic                                i_ready,
    output logic                                o_accept,
    output logic        [$clog2(DEPTH + 2)-1:0] o_pending  // commands not yet acted on
);

  // ARRIVAL
  // One cycle adds the lead and one compares it with the host key.
  logic                               in_valid_r;
  stream_op_e                         in_op_r;
  logic                               in_all_r;
  logic       [         TX_SID_W-1:0] in_stream_r;
  stime_t                             in_key_r;
  stime_t                             in_lead_r;
  cmd_t                               push;
  logic                               fifo_ready;
  logic       [$clog2(DEPTH + 1)-1:0] fill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_cmd.valid && (i_cmd.op != SCMD_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    in_op_r     <= i_cmd.op;
    in_all_r    <= i_cmd.all;
    in_stream_r <= i_cmd.stream;
    in_key_r    <= i_cmd.start_key;
    in_lead_r   <= i_stime + STIME_W'(START_LEAD_BYTES);
  end

  always_comb begin
    push.op        = in_op_r;
    push.all       = in_all_r;
    push.stream    = in_stream_r;
    // A START_KEY of 0 asks for no key of its own. Its reset value would
    // otherwise read as hours ahead once schedule time passes 2^47.
    push.first_key = ((in_key_r == '0) || key_earlier(in_key_r, in_lead_r)) ? in_lead_r : in_key_r;
  end

  // QUEUE
  // The head of the queue is held in a register of its own, filled straight
  // from the arrival stage when the queue behind it is empty. The command
  // execution then starts from flip-flops rather than the queue's read
  // multiplexer, without adding a cycle.
  logic                     head_valid_r;
  cmd_t                     head_r;
  logic                     head_load;
  logic                     rest_valid;
  logic                     rest_take;
  logic                     rest_push;
  cmd_t                     rest_data;
  logic [$clog2(DEPTH)-1:0] rest_fill;

  assign head_load = !head_valid_r || i_ready;
  assign rest_take = head_load && rest_valid;
  assign rest_push = in_valid_r && !(head_load && !rest_valid);

  // The host stops at DEPTH commands with the head (see o_accept), so DEPTH - 1
  // wait behind it.
  vt_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(DEPTH - 1)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rest_push),
      .o_ready(fifo_ready),
      .i_data (push),
      .o_valid(rest_valid),
      .i_ready(rest_take),
      .o_data (rest_data),
      .o_count(rest_fill)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (head_load) begin
      head_valid_r <= rest_valid || in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= rest_valid ? rest_data : push;
    end
  end

  assign o_valid = head_valid_r;
  assign o_cmd   = head_r;
  assign fill    = $bits(fill)'(rest_fill) + $bits(fill)'(head_valid_r);

  // The host port holds a STREAM_CMD write while this is low. Two commands can
  // still be on their way here when it falls, so it falls two entries early.
  assign o_accept  = fill < $bits(fill)'(DEPTH - 2);
  assign o_pending = $bits(o_pending)'(fill) + $bits(o_pending)'(in_valid_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_push |-> fifo_ready)
  else $error("vt_sched_cmd: stream command queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_valid |-> head_valid_r)
  else $error("vt_sched_cmd: queue holds commands behind an empty head");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill <= $bits(fill)'(DEPTH))
  else $error("vt_sched_cmd: more commands than DEPTH");
`endif

endmodule
