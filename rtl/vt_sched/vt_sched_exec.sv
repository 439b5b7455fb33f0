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
  localparam int GROUPS = TX_STREAMS / KILL_GROUP_W;
  localparam int GROUP_IDX_W = $clog2(GROUPS);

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

  // GROUP WALK
  // A start of every stream that cannot act on all streams at once takes one
  // group of 16 per cycle, the lowest one not yet done whose rows are all
  // read. Groups with no stream to start are done without a cycle of their own.
  logic [      GROUPS-1:0] group_done_r;
  logic [      GROUPS-1:0] group_done_nxt;
  logic [      GROUPS-1:0] group_read;  // no row stale, or the commit snapshot in use
  logic [      GROUPS-1:0] group_some;  // a stream of the group to start
  logic [      GROUPS-1:0] group_ready;
  logic [      GROUPS-1:0] group_skip;
  logic [ GROUP_IDX_W-1:0] group_sel;
  logic [KILL_GROUP_W-1:0] group_start;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_read[group]  = before_commit || (i_stale[group*KILL_GROUP_W+:KILL_GROUP_W] == '0);
      group_some[group]  = (start_startable[group*KILL_GROUP_W+:KILL_GROUP_W] != '0);
      group_ready[group] = !group_done_r[group] && group_read[group] && group_some[group];
      group_skip[group]  = !group_done_r[group] && group_read[group] && !group_some[group];
    end

    group_sel = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_ready[group]) begin
        group_sel = GROUP_IDX_W'(group);
      end
    end
    group_start = start_startable[group_sel*KILL_GROUP_W+:KILL_GROUP_W];
  end

  // COMMAND EXECUTION
  // A start of every stream acts on all streams in one cycle when no running
  // stream would stay as it is and no row is stale. Otherwise it walks the
  // groups. Release waits while a start is queued, so a start acts at its
  // arrival.
  logic cmd_is_start;
  logic cmd_is_stop;
  logic cmd_go;
  logic start_one;
  logic start_all_now;
  logic walk;
  logic walk_act;

  always_comb begin
    cmd_is_start = (cmd_head.op == SCMD_START);
    cmd_is_stop = (cmd_head.op == SCMD_STOP);
    cmd_go = cmd_head_valid && !i_commit && !(cmd_is_start && cmd_head.all) &&
        (!cmd_is_start || before_commit || !i_stale[cmd_head.stream]);
    start_one = cmd_go && cmd_is_start && start_startable[cmd_head.stream];
    start_all_now = cmd_head_valid && !i_commit && cmd_is_start && cmd_head.all && !before_commit &&
        (group_done_r == '0) && (i_stale == '0) && ((i_running & ~i_startable) == '0);
    walk = cmd_head_valid && !i_commit && cmd_is_start && cmd_head.all && !start_all_now;
    walk_act = walk && (group_ready != '0);

    o_start_apply = start_one || start_all_now || walk_act;
    o_stop_apply = cmd_go && cmd_is_stop;
    o_start_wait = cmd_head_valid && cmd_is_start;
    o_cmd_hold = i_commit || (cmd_head_valid && (cmd_is_start || cmd_is_stop));

    group_done_nxt = group_done_r;
    if (walk) begin
      group_done_nxt = group_done_r | group_skip | (GROUPS'(walk_act) << group_sel);
    end
    cmd_pop = cmd_go || start_all_now || (walk && (group_done_nxt == '1));
    if (cmd_pop) begin
      group_done_nxt = '0;
    end

    o_kill.valid = i_commit || o_start_apply || o_stop_apply || i_time_stop || i_repark;
    o_kill.all = i_commit || (o_stop_apply && cmd_head.all) || start_all_now;
    o_kill.group = walk_act;
    o_kill.mask = group_start;
    o_kill.stream = i_time_stop ? i_time_stop_stream : (i_repark ? i_repark_stream :
        (cmd_head.all ? TX_SID_W'(group_sel) << KILL_MEMBER_W : cmd_head.stream));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_done_r <= '0;
    end else begin
      group_done_r <= group_done_nxt;
    end
  end

  // STREAMS STARTED AND STOPPED
  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      o_start[s] = (start_all_now && i_startable[s]) ||
          (start_one && (cmd_head.stream == TX_SID_W'(s))) ||
          (walk_act && (s / KILL_GROUP_W == int'(group_sel)) && start_startable[s]);
      o_stop[s] = o_stop_apply && (cmd_head.all || (cmd_head.stream == TX_SID_W'(s)));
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

  // Every cycle in which a group not yet done has all its rows read ends at
  // least one group, so a walk takes at most one such cycle per group.
  logic [GROUP_IDX_W:0] walk_cycles_r;
  logic                 walk_ready;

  assign walk_ready = walk && ((group_read & ~group_done_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_pop) begin
      walk_cycles_r <= '0;
    end else if (walk_ready) begin
      walk_cycles_r <= walk_cycles_r + 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_ready |-> (walk_cycles_r < (GROUP_IDX_W + 1)'(GROUPS)))
  else $error("vt_sched: start of every stream walks more than %0d cycles", GROUPS);

  // A start removes the frames of every stream that it starts and of no
  // running stream that it leaves as it is.
  logic [TX_STREAMS-1:0] kill_hit;

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      kill_hit[s] = kill_hits(o_kill, TX_SID_W'(s));
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start_apply |-> ((kill_hit & i_running & ~start_startable) == '0))
  else $error("vt_sched: start kills a running stream that it leaves as it is");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start_apply |-> ((o_start & ~kill_hit) == '0))
  else $error("vt_sched: stream started without a kill of its frames");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_time_stop || i_repark) |-> !(i_commit || o_start_apply || o_stop_apply))
  else $error("vt_sched: time stop or repark in the cycle of a command kill");
`endif

endmodule
