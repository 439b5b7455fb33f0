// Stream command queue and command execution, in order with commits.
module vt_sched_exec
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  stime_t                       i_stime,
    input  stream_cmd_t                  i_cmd,
    output logic                         o_cmd_ready,
    input  logic                         i_commit,
    input  logic        [TX_STREAMS-1:0] i_running,
    input  logic        [TX_STREAMS-1:0] i_stale,
    input  logic        [TX_STREAMS-1:0] i_startable,
    input  logic        [TX_STREAMS-1:0] i_cfg_absolute,
    input  logic        [TX_STREAMS-1:0] i_cfg_timed,
    input  logic                         i_time_stop,
    input  logic        [  TX_SID_W-1:0] i_time_stop_stream,
    input  logic                         i_repark,
    input  logic        [  TX_SID_W-1:0] i_repark_stream,
    output logic                         o_start_apply,
    output logic                         o_stop_apply,
    output logic                         o_start_wait,        // a start is queued
    output logic                         o_cmd_hold,          // a commit, or a start or stop queued
    output logic        [TX_STREAMS-1:0] o_start,
    output logic        [TX_STREAMS-1:0] o_stop,
    output stime_t                       o_start_key,
    output logic        [TX_STREAMS-1:0] o_start_absolute,
    output logic        [TX_STREAMS-1:0] o_start_timed,
    output kill_t                        o_kill
);

  localparam int CMD_DEPTH = 8;
  localparam int PENDING_W = $clog2(CMD_DEPTH + 2);
  localparam logic [TX_SID_W-1:0] LAST_STREAM = TX_SID_W'(TX_STREAMS - 1);

  // COMMAND QUEUE
  logic                 cmd_head_valid;
  cmd_t                 cmd_head;
  logic                 cmd_pop;
  logic [PENDING_W-1:0] cmd_pending;

  vt_sched_cmd #(
      .DEPTH(CMD_DEPTH)
  ) u_cmd (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_stime  (i_stime),
      .i_cmd    (i_cmd),
      .o_valid  (cmd_head_valid),
      .o_cmd    (cmd_head),
      .i_ready  (cmd_pop),
      .o_accept (o_cmd_ready),
      .o_pending(cmd_pending)
  );

  // COMMAND AND COMMIT ORDER
  // Commands written before a commit act as if before it, even when they
  // leave the queue after it: a start looks at ENABLE, MODE and START_AT as
  // they were in the bank active at the commit.
  logic [ PENDING_W-1:0] before_commit_r;  // queued commands written before the last commit
  logic                  before_commit;
  logic [TX_STREAMS-1:0] snap_startable_r;
  logic [TX_STREAMS-1:0] snap_absolute_r;
  logic [TX_STREAMS-1:0] snap_timed_r;
  logic [TX_STREAMS-1:0] start_startable;

  assign before_commit    = (before_commit_r != '0);
  assign start_startable  = before_commit ? snap_startable_r : i_startable;
  assign o_start_absolute = before_commit ? snap_absolute_r : i_cfg_absolute;
  assign o_start_timed    = before_commit ? snap_timed_r : i_cfg_timed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      before_commit_r <= '0;
    end else if (i_commit) begin
      before_commit_r <= cmd_pending;
    end else if (cmd_pop && before_commit) begin
      before_commit_r <= before_commit_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      snap_startable_r <= i_startable;
      snap_absolute_r  <= i_cfg_absolute;
      snap_timed_r     <= i_cfg_timed;
    end
  end

  // COMMAND EXECUTION
  // A start of every stream acts on all streams in one cycle when no running
  // stream would stay as it is. Otherwise it walks the streams one per cycle.
  // Release waits while a start is queued, so a start acts at its arrival.
  logic [TX_SID_W-1:0] all_ptr_r;
  logic [TX_SID_W-1:0] all_ptr_nxt;
  logic [TX_SID_W-1:0] cmd_stream;
  logic                cmd_is_start;
  logic                cmd_is_stop;
  logic                cmd_go;
  logic                start_all_now;

  always_comb begin
    cmd_stream = cmd_head.all ? all_ptr_r : cmd_head.stream;
    cmd_is_start = (cmd_head.op == SCMD_START);
    cmd_is_stop = (cmd_head.op == SCMD_STOP);
    cmd_go       = cmd_head_valid && !i_commit && (cmd_is_stop ||
        (cmd_is_start && (before_commit || !i_stale[cmd_stream])) || (!cmd_is_start && !cmd_is_stop));
    start_all_now = cmd_head_valid && !i_commit && cmd_is_start && cmd_head.all && !before_commit &&
        (all_ptr_r == '0) && (i_stale == '0) && ((i_running & ~i_startable) == '0);
    o_start_apply = (cmd_go && cmd_is_start && start_startable[cmd_stream]) || start_all_now;
    o_stop_apply = cmd_go && cmd_is_stop;
    o_start_wait = cmd_head_valid && cmd_is_start;
    o_cmd_hold = i_commit || (cmd_head_valid && (cmd_is_start || cmd_is_stop));

    all_ptr_nxt = all_ptr_r;
    cmd_pop = cmd_go || start_all_now;
    if (cmd_go && cmd_is_start && cmd_head.all && !start_all_now) begin
      all_ptr_nxt = all_ptr_r + 1'b1;
      cmd_pop     = (all_ptr_r == LAST_STREAM);
    end

    o_kill.valid  = i_commit || o_start_apply || o_stop_apply || i_time_stop || i_repark;
    o_kill.all    = i_commit || (o_stop_apply && cmd_head.all) || start_all_now;
    o_kill.group  = 1'b0;
    o_kill.mask   = '0;
    o_kill.stream = i_time_stop ? i_time_stop_stream : (i_repark ? i_repark_stream : cmd_stream);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_ptr_r <= '0;
    end else begin
      all_ptr_r <= all_ptr_nxt;
    end
  end

  // STREAMS STARTED AND STOPPED
  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      o_start[s] = o_start_apply && (start_all_now ? i_startable[s] : (cmd_stream == TX_SID_W'(s)));
      o_stop[s] = o_stop_apply && (cmd_head.all || (cmd_stream == TX_SID_W'(s)));
    end
  end

  assign o_start_key = cmd_head.first_key;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_start_apply && o_stop_apply))
  else $error("vt_sched: start and stop applied in one cycle");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_pop |-> cmd_head_valid)
  else $error("vt_sched: command popped from an empty queue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) before_commit_r <= cmd_pending)
  else $error("vt_sched: more commands before the commit than queued");
`endif

endmodule
