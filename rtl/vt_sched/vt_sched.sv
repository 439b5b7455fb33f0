// Stream scheduler: frame generation and the time-ordered launch queue.
module vt_sched
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  stime_t                       i_stime,
    input  stream_cmd_t                  i_cmd,
    output logic                         o_cmd_ready,
    input  logic                         i_commit,
    input  logic                         i_gen_bank,
    output tbl_req_t                     o_tbl_req,
    input  tbl_rsp_t                     i_tbl_rsp,
    output logic                         o_desc_valid,
    output tx_desc_t                     o_desc,
    input  logic                         i_desc_ready,
    output logic        [TX_STREAMS-1:0] o_running,
    input  mix_cfg_t                     i_mix,
    output logic                         o_release_valid,
    output logic                         o_release_bank,
    input  tod_t                         i_tod,
    input  logic        [  INC_NS_W-1:0] i_inc_ns,
    input  logic        [    FRAC_W-1:0] i_inc_frac,
    input  logic                         i_slew_active,
    input  logic        [    FRAC_W-1:0] i_slew_frac,
    // Time-of-day SET and STEP: a command waits (i_jump_wait) until the
    // scheduler allows it (o_jump_go), and i_jump marks its cycle m, the first
    // whose i_tod is on the new time base.
    input  logic                         i_jump_wait,
    output logic                         o_jump_go,
    input  logic                         i_jump,
    input  logic                         i_gate_launch,    // a gated frame started
    output logic        [GATE_NUM_W-1:0] o_gate_free,      // gated frames freed from the gate
    input  logic        [  TX_SID_W-1:0] i_abs_skip_sel,
    output logic        [          31:0] o_abs_skip_count
);

  localparam int CMD_DEPTH = 8;
  localparam logic [TX_SID_W-1:0] LAST_STREAM = TX_SID_W'(TX_STREAMS - 1);

  // PER-STREAM STATE
  logic [TX_STREAMS-1:0] running_r;
  logic [TX_STREAMS-1:0] running_nxt;
  logic [TX_STREAMS-1:0] stale_r;  // cached configuration not yet read from the active bank
  logic [TX_STREAMS-1:0] stale_nxt;
  logic [TX_STREAMS-1:0] startable_r;
  logic [TX_STREAMS-1:0] startable_nxt;
  logic [TX_STREAMS-1:0] gen_done_r;  // the last frame of the repeat count is generated
  logic [TX_STREAMS-1:0] gen_done_nxt;
  logic [1:0] need_r[TX_STREAMS];  // free pending slots
  logic [1:0] need_nxt[TX_STREAMS];
  logic [1:0] queued_r[TX_STREAMS];  // live queue entries
  logic [1:0] queued_nxt[TX_STREAMS];
  logic [TX_STREAMS-1:0] gen_fresh_r;  // next frame is frame 0, taken from the configuration
  logic [TX_STREAMS-1:0] gen_fresh_nxt;
  stime_t gen_key_r[TX_STREAMS];  // next key before the clamp
  stime_t gen_key_nxt[TX_STREAMS];
  logic [TX_STREAMS-1:0] com_any_r;  // a frame was released since the start
  logic [TX_STREAMS-1:0] com_any_nxt;
  stime_t com_key_r[TX_STREAMS];  // last released key, or the first key
  stime_t com_key_nxt[TX_STREAMS];
  logic [TX_STREAMS-1:0] parked_r;  // started, waiting for the sweep to place frame 0
  logic [TX_STREAMS-1:0] placed_r;  // frame 0 of a timed start placed and not yet released
  logic [TX_STREAMS-1:0] placed_nxt;

  // ABSOLUTE-TIME STATE
  // A SET or STEP that waits removes the pending absolute-time frames (flush),
  // and its first cycle on the new base (jump) regenerates their streams.
  logic jump_wait_r;
  logic jump_event;
  logic abs_flush;
  logic [TX_STREAMS-1:0] abs_kind;
  logic [TX_STREAMS-1:0] timed_kind;
  logic [TX_STREAMS-1:0] abs_gen_ok;
  logic [TX_STREAMS-1:0] abs_block_none;
  logic [TX_STREAMS-1:0] abs_block_com;
  logic last_valid;
  stime_t last_key;
  logic [TX_STREAMS-1:0] abs_done;
  logic [TX_STREAMS-1:0] cfg_absolute;
  logic abs_place;
  logic abs_placing;
  logic [TX_SID_W-1:0] abs_place_stream;
  stime_t abs_place_key;
  tod_t g1_tod_key;  // time-of-day key of the stream in the first stage

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_wait_r <= 1'b0;
    end else begin
      jump_wait_r <= i_jump_wait;
    end
  end

  assign jump_event = i_jump || (jump_wait_r && !i_jump_wait);
  assign abs_flush  = i_jump_wait || jump_event;

  // STATE RAM PORTS
  gen_row_t g1_row;
  logic com_read_valid;
  logic [TX_SID_W-1:0] com_read_row;

  // COMMAND QUEUE
  logic cmd_head_valid;
  cmd_t cmd_head;
  logic cmd_pop;
  logic [$clog2(CMD_DEPTH + 2)-1:0] cmd_pending;

  vt_sched_cmd #(
      .DEPTH(CMD_DEPTH)
  ) u_cmd (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_stime (i_stime),
      .i_cmd   (i_cmd),
      .o_valid (cmd_head_valid),
      .o_cmd   (cmd_head),
      .i_ready (cmd_pop),
      .o_accept(o_cmd_ready),
      .o_pending(cmd_pending)
  );

  // COMMAND AND COMMIT ORDER
  // Commands written before a commit act as if before it, even when they
  // leave the queue after it: a start looks at ENABLE, MODE and START_AT as
  // they were in the bank active at the commit.
  logic [$clog2(
CMD_DEPTH + 2
)-1:0] before_commit_r;  // queued commands written before the last commit
  logic before_commit;
  logic [TX_STREAMS-1:0] snap_startable_r;
  logic [TX_STREAMS-1:0] snap_absolute_r;
  logic [TX_STREAMS-1:0] snap_timed_r;
  logic [TX_STREAMS-1:0] start_startable;
  logic [TX_STREAMS-1:0] start_absolute;
  logic [TX_STREAMS-1:0] start_timed;
  logic [TX_STREAMS-1:0] cfg_timed;

  assign before_commit   = (before_commit_r != '0);
  assign start_startable = before_commit ? snap_startable_r : startable_r;
  assign start_absolute  = before_commit ? snap_absolute_r : cfg_absolute;
  assign start_timed     = before_commit ? snap_timed_r : cfg_timed;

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
      snap_startable_r <= startable_r;
      snap_absolute_r  <= cfg_absolute;
      snap_timed_r     <= cfg_timed;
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
  logic                start_apply;
  logic                start_all_now;
  logic                stop_apply;
  logic                start_wait;
  logic                kill_valid;
  logic                kill_all;
  logic                time_stop;
  logic [TX_SID_W-1:0] time_stop_stream;
  logic                repark;
  logic [TX_SID_W-1:0] repark_stream;
  logic [TX_SID_W-1:0] kill_stream;

  always_comb begin
    cmd_stream = cmd_head.all ? all_ptr_r : cmd_head.stream;
    cmd_is_start = (cmd_head.op == SCMD_START);
    cmd_is_stop = (cmd_head.op == SCMD_STOP);
    cmd_go       = cmd_head_valid && !i_commit && (cmd_is_stop ||
        (cmd_is_start && (before_commit || !stale_r[cmd_stream])) || (!cmd_is_start && !cmd_is_stop));
    start_all_now = cmd_head_valid && !i_commit && cmd_is_start && cmd_head.all && !before_commit &&
        (all_ptr_r == '0) && (stale_r == '0) && ((running_r & ~startable_r) == '0);
    start_apply = (cmd_go && cmd_is_start && start_startable[cmd_stream]) || start_all_now;
    stop_apply = cmd_go && cmd_is_stop;
    start_wait = cmd_head_valid && cmd_is_start;

    all_ptr_nxt = all_ptr_r;
    cmd_pop = cmd_go || start_all_now;
    if (cmd_go && cmd_is_start && cmd_head.all && !start_all_now) begin
      all_ptr_nxt = all_ptr_r + 1'b1;
      cmd_pop     = (all_ptr_r == LAST_STREAM);
    end

    kill_valid = i_commit || start_apply || stop_apply || time_stop || repark;
    kill_all = i_commit || (stop_apply && cmd_head.all) || start_all_now;
    kill_stream = time_stop ? time_stop_stream : (repark ? repark_stream : cmd_stream);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_ptr_r <= '0;
    end else begin
      all_ptr_r <= all_ptr_nxt;
    end
  end

  // TABLE REFRESH
  // After a reset and after every commit, every row of the active bank is
  // read into the configuration cache. A running stream is regenerated from
  // its committed state when its row arrives.
  logic     [TX_SID_W-1:0] rsp_row;
  logic                    rsp_accept;
  cfg_t                    rsp_cfg;
  com_row_t                rsp_com;
  logic                    rsp_valid;

  vt_sched_sweep u_sweep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (i_commit || jump_event),
      .o_tbl_req   (o_tbl_req),
      .i_gnt       (i_tbl_rsp.gnt),
      .i_rvalid    (i_tbl_rsp.rvalid),
      .o_rsp_valid (rsp_valid),
      .o_rsp_row   (rsp_row),
      .o_next_valid(com_read_valid),
      .o_next_row  (com_read_row)
  );

  always_comb begin
    rsp_accept = rsp_valid && (i_tbl_rsp.bank == i_gen_bank) && stale_r[rsp_row] && !i_commit &&
        !(i_jump_wait && abs_kind[rsp_row]);
    rsp_cfg = cfg_from_row(i_tbl_rsp.rdata);
  end

  logic                    regen_apply;
  logic     [TX_SID_W-1:0] regen_row_r;
  refresh_e                regen_action_r;
  logic                    regen_fresh;
  stime_t                  regen_key;
  logic                    regen_write;
  gen_row_t                regen_row;

  vt_sched_regen u_regen (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_commit   (i_commit),
      .i_valid    (rsp_accept),
      .i_stream   (rsp_row),
      .i_cfg      (rsp_cfg),
      .i_com      (rsp_com),
      .i_running  (running_r[rsp_row]),
      .i_any      (com_any_r[rsp_row]),
      .i_key      (com_key_r[rsp_row]),
      .o_valid    (regen_apply),
      .o_stream   (regen_row_r),
      .o_action   (regen_action_r),
      .o_fresh    (regen_fresh),
      .o_key      (regen_key),
      .o_row_write(regen_write),
      .o_row      (regen_row)
  );

  // CONFIGURATION CACHE
  logic [    TX_SID_W-1:0] pick_stream;
  logic                    pick_valid;
  logic [$bits(cfg_t)-1:0] cfg_rdata;

  vt_ram_1r1w #(
      .WIDTH($bits(cfg_t)),
      .DEPTH(TX_STREAMS)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (rsp_accept),
      .i_waddr(rsp_row),
      .i_wdata(rsp_cfg),
      .i_re   (pick_valid),
      .i_raddr(pick_stream),
      .o_rdata(cfg_rdata)
  );

  // LAUNCH QUEUE
  entry_t queue_cand;
  logic   ins_valid_r;
  entry_t ins_entry_r;
  pend_t  ins_pend_r;
  logic   ins_apply;
  logic   pop;
  logic   head_valid;
  entry_t head;

  vt_sched_queue u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cand         (queue_cand),
      .i_ins_valid    (ins_apply),
      .i_ins          (ins_entry_r),
      .i_pop          (pop),
      .i_kill_valid   (kill_valid),
      .i_kill_all     (kill_all),
      .i_kill_stream  (kill_stream),
      .i_kill_absolute(abs_flush),
      .o_head_valid   (head_valid),
      .o_head         (head)
  );

  // GENERATOR STAGES
  logic                    g2_seen;
  logic     [TX_SID_W-1:0] g2_stream;
  logic                    g2_apply;
  logic                    g2_absolute;
  logic                    g2_next_fresh;
  stime_t                  g2_next_key;
  gen_row_t                g2_row;

  // RELEASE
  logic                    rel_valid;
  logic     [TX_SID_W-1:0] rel_stream;
  stime_t                  rel_key;
  logic                    rel_last;
  logic                    rel_first;
  logic                    rel_gated;
  logic                    rel_absolute;
  tod_t                    rel_tod_key;
  com_row_t                com_row;
  logic                    release_hold;
  logic                    timed_hold;

  assign release_hold = kill_valid || start_wait || abs_placing || timed_hold;

  vt_sched_release u_release (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stime        (i_stime),
      .i_gen_bank     (i_gen_bank),
      .i_running      (running_r & ~parked_r & ~abs_block_none),
      .i_stale        (stale_r | abs_block_com),
      .i_gen_done     (gen_done_r),
      .i_queued       (queued_r),
      .i_gen_key      (gen_key_r),
      .i_com_key      (com_key_r),
      .i_head_valid   (head_valid),
      .i_head         (head),
      .i_ins_valid    (ins_valid_r),
      .i_ins_apply    (ins_apply),
      .i_ins_entry    (ins_entry_r),
      .i_ins_pend     (ins_pend_r),
      .i_hold         (release_hold),
      .i_hold_absolute(i_jump_wait),
      .o_pop          (pop),
      .o_rel_valid    (rel_valid),
      .o_rel_stream   (rel_stream),
      .o_rel_key      (rel_key),
      .o_rel_last     (rel_last),
      .o_rel_first    (rel_first),
      .o_rel_gated    (rel_gated),
      .o_rel_absolute (rel_absolute),
      .o_rel_tod_key  (rel_tod_key),
      .o_last_valid   (last_valid),
      .o_last_key     (last_key),
      .o_rel_bank     (o_release_bank),
      .o_rel_row      (com_row),
      .o_desc_valid   (o_desc_valid),
      .o_desc         (o_desc),
      .i_desc_ready   (i_desc_ready)
  );

  // COMMITTED STATE RAM
  vt_sched_com_state u_com_state (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (rel_valid),
      .i_write_stream(rel_stream),
      .i_write_row   (com_row),
      .i_read_valid  (com_read_valid),
      .i_read_stream (com_read_row),
      .o_read_row    (rsp_com)
  );

  // PICK
  logic                  g1_valid;
  logic [  TX_SID_W-1:0] g1_stream;
  logic [TX_STREAMS-1:0] can_generate;

  assign can_generate = running_r & ~stale_r & ~gen_done_r & ~parked_r & abs_gen_ok;

  // TIMED START AND STOP
  logic   [TX_STREAMS-1:0] start_mask;
  logic   [TX_STREAMS-1:0] stop_mask;
  logic                    place;
  logic   [  TX_SID_W-1:0] place_stream;
  stime_t                  place_key;

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      start_mask[s] = start_apply &&
          (start_all_now ? startable_r[s] : (cmd_stream == TX_SID_W'(s)));
      stop_mask[s] = stop_apply && (cmd_head.all || (cmd_stream == TX_SID_W'(s)));
    end
  end

  vt_sched_timed u_timed (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stime        (i_stime),
      .i_tod          (i_tod),
      .i_inc_ns       (i_inc_ns),
      .i_inc_frac     (i_inc_frac),
      .i_slew_active  (i_slew_active),
      .i_slew_frac    (i_slew_frac),
      .i_rsp_valid    (rsp_valid && (i_tbl_rsp.bank == i_gen_bank)),
      .i_rsp_row      (rsp_row),
      .i_rsp_data     (i_tbl_rsp.rdata),
      .i_running      (running_r),
      .i_stale        (stale_r),
      .i_gen_key      (gen_key_r),
      .i_start        (start_mask),
      .i_stop         (stop_mask),
      .i_hold         (i_commit || start_apply || stop_apply),
      .i_commit       (i_commit),
      .i_park         (start_timed & ~start_absolute),
      .i_absolute     (abs_kind),
      .i_placed       (placed_r),
      .i_jump_wait    (i_jump_wait),
      .i_jump         (jump_event),
      .i_rel_gated    (rel_valid && rel_gated),
      .i_gate_launch  (i_gate_launch),
      .o_jump_go      (o_jump_go),
      .o_gate_free    (o_gate_free),
      .o_repark       (repark),
      .o_repark_stream(repark_stream),
      .o_release_hold (timed_hold),
      .i_head_valid   (head_valid),
      .i_head_key     (head.key),
      .i_head_stream  (head.stream),
      .o_parked       (parked_r),
      .o_place        (place),
      .o_place_stream (place_stream),
      .o_place_key    (place_key),
      .o_stop         (time_stop),
      .o_stop_stream  (time_stop_stream)
  );

  // ABSOLUTE-TIME KEYS
  vt_sched_abs u_abs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_stime(i_stime),
      .i_tod(i_tod),
      .i_inc_ns(i_inc_ns),
      .i_inc_frac(i_inc_frac),
      .i_slew_active(i_slew_active),
      .i_slew_frac(i_slew_frac),
      .i_cfg_write(rsp_accept),
      .i_cfg_stream(rsp_row),
      .i_cfg(abs_cfg_from_row(i_tbl_rsp.rdata)),
      .o_cfg_absolute(cfg_absolute),
      .o_cfg_timed(cfg_timed),
      .i_running(running_r),
      .i_start(start_mask),
      .i_start_absolute(start_absolute),
      .i_start_timed(start_timed),
      .i_commit(i_commit),
      .i_com_read_valid(com_read_valid),
      .i_com_read_stream(com_read_row),
      .i_regen          (regen_apply && ((regen_action_r == REFRESH_FRESH) ||
                                         (regen_action_r == REFRESH_ADVANCE))),
      .i_regen_stream(regen_row_r),
      .i_regen_fresh(regen_action_r == REFRESH_FRESH),
      .i_regen_placed(placed_r[regen_row_r]),
      .i_flush(i_jump_wait),
      .i_jump(jump_event),
      .i_take(pick_valid),
      .i_take_stream(pick_stream),
      .i_gen(g2_seen),
      .i_gen_stream(g2_stream),
      .i_read_stream(g1_stream),
      .o_read_tkey(g1_tod_key),
      .o_absolute(abs_kind),
      .o_timed(timed_kind),
      .o_gen_ok(abs_gen_ok),
      .o_block_none(abs_block_none),
      .o_block_com(abs_block_com),
      .o_done(abs_done),
      .o_placing(abs_placing),
      .o_place(abs_place),
      .o_place_stream(abs_place_stream),
      .o_place_key(abs_place_key),
      .i_last_valid(last_valid),
      .i_last_key(last_key),
      .i_rel_valid(rel_valid),
      .i_rel_stream(rel_stream),
      .i_rel_absolute(rel_absolute),
      .i_rel_tod_key(rel_tod_key),
      .i_skip_sel(i_abs_skip_sel),
      .o_skip_count(o_abs_skip_count)
  );

  vt_sched_pick u_pick (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_can_generate(can_generate),
      .i_need        (need_r),
      .i_pop         (pop),
      .i_pop_stream  (head.stream),
      .i_kill_valid  (kill_valid),
      .i_kill_all    (kill_all),
      .i_kill_stream (kill_stream),
      .o_pick_valid  (pick_valid),
      .o_pick_stream (pick_stream),
      .o_g1_valid    (g1_valid),
      .o_g1_stream   (g1_stream)
  );

  // GENERATE
  vt_sched_gen u_gen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stime      (i_stime),
      .i_mix        (i_mix),
      .i_valid      (g1_valid),
      .i_stream     (g1_stream),
      .i_cfg        (cfg_t'(cfg_rdata)),
      .i_fresh      (gen_fresh_r[g1_stream]),
      .i_key        (gen_key_r[g1_stream]),
      .i_row        (g1_row),
      .i_absolute   (abs_kind[g1_stream]),
      .i_timed      (timed_kind[g1_stream]),
      .i_tod_key    (g1_tod_key),
      .i_kill_valid (kill_valid),
      .i_kill_all   (kill_all),
      .i_kill_stream(kill_stream),
      .i_flush      (abs_flush),
      .o_seen       (g2_seen),
      .o_stream     (g2_stream),
      .o_apply      (g2_apply),
      .o_absolute   (g2_absolute),
      .o_next_fresh (g2_next_fresh),
      .o_next_key   (g2_next_key),
      .o_row        (g2_row),
      .o_cand       (queue_cand),
      .o_ins_valid  (ins_valid_r),
      .o_ins_entry  (ins_entry_r),
      .o_ins_pend   (ins_pend_r)
  );

  // GENERATION STATE
  vt_sched_gen_state u_gen_state (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pick_valid  (pick_valid),
      .i_pick_stream (pick_stream),
      .i_read_stream (g1_stream),
      .o_read_row    (g1_row),
      .i_gen_write   (g2_apply),
      .i_gen_stream  (g2_stream),
      .i_gen_row     (g2_row),
      .i_regen_write (regen_write),
      .i_regen_stream(regen_row_r),
      .i_regen_row   (regen_row)
  );

  assign ins_apply = i_rst_n && ins_valid_r && !(kill_valid && (kill_all || (ins_entry_r.stream == kill_stream))) &&
      !(abs_flush && ins_entry_r.absolute);

  // STREAM STATE UPDATE
  // Pipeline events first, then commands, then a commit, which win in that
  // order when they meet on one stream.
  always_comb begin
    running_nxt   = running_r;
    stale_nxt     = stale_r;
    startable_nxt = startable_r;
    gen_done_nxt  = gen_done_r;
    need_nxt      = need_r;
    queued_nxt    = queued_r;
    gen_fresh_nxt = gen_fresh_r;
    gen_key_nxt   = gen_key_r;
    com_any_nxt   = com_any_r;
    com_key_nxt   = com_key_r;
    placed_nxt    = placed_r;

    if (place) begin
      gen_key_nxt[place_stream] = place_key;
      com_key_nxt[place_stream] = place_key;
      placed_nxt[place_stream]  = 1'b1;
    end

    if (abs_place) begin
      gen_key_nxt[abs_place_stream] = abs_place_key;
    end

    if (pop) begin
      need_nxt[head.stream]   = need_nxt[head.stream] + 1'b1;
      queued_nxt[head.stream] = queued_nxt[head.stream] - 1'b1;
    end

    if (pick_valid) begin
      need_nxt[pick_stream] = need_nxt[pick_stream] - 1'b1;
    end

    if (ins_apply) begin
      queued_nxt[ins_entry_r.stream] = queued_nxt[ins_entry_r.stream] + 1'b1;
      if (ins_pend_r.last) begin
        gen_done_nxt[ins_entry_r.stream] = 1'b1;
      end
    end

    // An absolute-time stream keeps the key of this frame until its next one
    // is placed.
    if (g2_apply) begin
      gen_fresh_nxt[g2_stream] = g2_next_fresh;
      if (!g2_absolute) begin
        gen_key_nxt[g2_stream] = g2_next_key;
      end
    end

    if (rel_valid) begin
      com_any_nxt[rel_stream] = 1'b1;
      com_key_nxt[rel_stream] = rel_key;
      if (rel_last) begin
        running_nxt[rel_stream] = 1'b0;
      end
      if (rel_first) begin
        placed_nxt[rel_stream] = 1'b0;
      end
    end

    // An absolute-time stream past STOP ends once its frames have left.
    for (int s = 0; s < TX_STREAMS; s++) begin
      if (abs_done[s] && (queued_r[s] == '0) &&
          !(ins_valid_r && (ins_entry_r.stream == TX_SID_W'(s)))) begin
        running_nxt[s] = 1'b0;
      end
    end

    if (rsp_accept) begin
      startable_nxt[rsp_row] = row_startable(i_tbl_rsp.rdata);
    end

    if (regen_apply) begin
      stale_nxt[regen_row_r] = 1'b0;
      if (regen_action_r == REFRESH_IDLE) begin
        running_nxt[regen_row_r] = 1'b0;
      end
      if ((regen_action_r == REFRESH_FRESH) || (regen_action_r == REFRESH_ADVANCE)) begin
        gen_fresh_nxt[regen_row_r] = regen_fresh;
        gen_key_nxt[regen_row_r]   = regen_key;
      end
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (abs_flush && abs_kind[s]) begin
        need_nxt[s]   = 2'd2;
        queued_nxt[s] = '0;
      end
      if (jump_event && abs_kind[s] && running_r[s]) begin
        stale_nxt[s] = 1'b1;
      end
    end

    if (time_stop) begin
      running_nxt[time_stop_stream] = 1'b0;
      need_nxt[time_stop_stream]    = '0;
      queued_nxt[time_stop_stream]  = '0;
    end

    // A frame 0 removed by a SET or STEP is generated again once placed on
    // the new time base, with no floor left from the old one.
    if (repark) begin
      need_nxt[repark_stream]      = 2'd2;
      queued_nxt[repark_stream]    = '0;
      gen_done_nxt[repark_stream]  = 1'b0;
      gen_fresh_nxt[repark_stream] = 1'b1;
      gen_key_nxt[repark_stream]   = i_stime;
      com_key_nxt[repark_stream]   = i_stime;
      placed_nxt[repark_stream]    = 1'b0;
    end

    if (stop_apply) begin
      for (int s = 0; s < TX_STREAMS; s++) begin
        if (cmd_head.all || (cmd_stream == TX_SID_W'(s))) begin
          running_nxt[s] = 1'b0;
          need_nxt[s]    = '0;
          queued_nxt[s]  = '0;
        end
      end
    end

    if (start_apply) begin
      for (int s = 0; s < TX_STREAMS; s++) begin
        if (start_all_now ? startable_r[s] : (cmd_stream == TX_SID_W'(s))) begin
          running_nxt[s]   = 1'b1;
          gen_done_nxt[s]  = 1'b0;
          need_nxt[s]      = 2'd2;
          queued_nxt[s]    = '0;
          gen_fresh_nxt[s] = 1'b1;
          gen_key_nxt[s]   = cmd_head.first_key;
          com_any_nxt[s]   = 1'b0;
          com_key_nxt[s]   = cmd_head.first_key;
        end
      end
    end

    if (i_commit) begin
      stale_nxt    = '1;
      gen_done_nxt = '0;
      for (int s = 0; s < TX_STREAMS; s++) begin
        need_nxt[s]   = 2'd2;
        queued_nxt[s] = '0;
      end
    end

    placed_nxt = placed_nxt & running_nxt & ~stop_mask & ~start_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= '0;
      stale_r     <= '1;
      startable_r <= '0;
      gen_done_r  <= '0;
      gen_fresh_r <= '0;
      com_any_r   <= '0;
      placed_r    <= '0;
      for (int s = 0; s < TX_STREAMS; s++) begin
        need_r[s]   <= '0;
        queued_r[s] <= '0;
      end
    end else begin
      running_r   <= running_nxt;
      stale_r     <= stale_nxt;
      startable_r <= startable_nxt;
      gen_done_r  <= gen_done_nxt;
      gen_fresh_r <= gen_fresh_nxt;
      com_any_r   <= com_any_nxt;
      placed_r    <= placed_nxt;
      need_r      <= need_nxt;
      queued_r    <= queued_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    gen_key_r <= gen_key_nxt;
    com_key_r <= com_key_nxt;
  end

  assign o_running = running_r;

  // A frame counts as released to the builder from the descriptor queue on,
  // so the bank copy after a commit also waits for frames still queued here.
  assign o_release_valid = rel_valid;

  // ASSERTIONS
`ifndef SYNTHESIS

  logic   order_seen_r;
  stime_t order_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_commit) begin
      order_seen_r <= 1'b0;
    end else if (pop) begin
      order_seen_r <= 1'b1;
    end
    if (pop) begin
      order_key_r <= head.key;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && order_seen_r |-> !key_earlier(
      head.key, order_key_r
  ))
  else $error("vt_sched: released key earlier than the previous one");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_apply |->
      (queued_r[ins_entry_r.stream] < 2'd2) || (pop && (head.stream == ins_entry_r.stream)))
  else $error("vt_sched: third entry for one stream");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && i_jump_wait |-> !head.absolute)
  else $error("vt_sched: absolute-time frame released while a SET or STEP waits");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) g2_apply |-> !stale_r[g2_stream])
  else $error("vt_sched: generated frame of a stale stream");

  for (genvar s = 0; s < TX_STREAMS; s++) begin : g_stream
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r[s] <= 2'd2)
    else $error("vt_sched: stream %0d holds more than two entries", s);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queued_r[s]) + 32'(need_r[s]) <= 2)
    else $error("vt_sched: stream %0d pending count past two", s);
  end
`endif

endmodule
