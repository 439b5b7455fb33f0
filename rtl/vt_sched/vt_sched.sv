// Stream scheduler: frame generation and the time-ordered launch queue.
module vt_sched
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input stime_t i_stime,
    input stream_cmd_t i_cmd,
    output logic o_cmd_ready,
    input logic i_commit,
    input logic i_gen_bank,
    output logic o_cache_fill,  // table rows not all read since the reset
    output tbl_req_t o_tbl_req,
    input tbl_rsp_t i_tbl_rsp,
    output logic o_desc_valid,
    output tx_desc_t o_desc,
    input logic i_desc_ready,
    output logic [TX_STREAMS-1:0] o_running,
    input mix_cfg_t i_mix,
    output logic o_release_valid,
    output logic o_release_bank,
    input tod_t i_tod,
    input logic [INC_NS_W-1:0] i_inc_ns,
    input logic [FRAC_W-1:0] i_inc_frac,
    input logic i_slew_active,
    input logic [FRAC_W-1:0] i_slew_frac,
    // Time-of-day SET and STEP: a command waits (i_jump_wait) until the
    // scheduler allows it (o_jump_go), and i_jump marks its cycle m, the first
    // whose i_tod is on the new time base.
    input logic i_jump_wait,
    output logic o_jump_go,
    input logic i_jump,
    input logic i_gate_launch,  // a gated frame started
    output logic [GATE_NUM_W-1:0] o_gate_free,  // gated frames freed from the gate
    input logic [TX_SID_W-1:0] i_abs_skip_sel,
    output logic [31:0] o_abs_skip_count
);

  // SIZES
  // A reduced build sets VT_TX_STREAMS and VT_TX_SID_W together. The stream
  // pick, the SET and STEP walk and the absolute-time pick work in groups of
  // 16 streams and need two groups or more.
`ifndef SYNTHESIS
  if (((1 << TX_SID_W) != TX_STREAMS) || (TX_STREAMS < 32)) begin : g_size_check
    $error("vt_sched: TX_STREAMS must be 2^TX_SID_W and at least 32");
  end
`endif

  // PER-STREAM STATE
  logic [TX_STREAMS-1:0] running_r;
  logic [TX_STREAMS-1:0] stale_r;
  logic [TX_STREAMS-1:0] startable_r;
  logic [TX_STREAMS-1:0] gen_done_r;
  logic [1:0] need_r[TX_STREAMS];
  logic [1:0] queued_r[TX_STREAMS];
  logic [TX_STREAMS-1:0] gen_fresh_r;
  logic [TX_STREAMS-1:0] gen_exact_r;
  stime_t gen_key_r[TX_STREAMS];
  logic [TX_STREAMS-1:0] com_any_r;
  stime_t com_key_r[TX_STREAMS];
  logic [TX_STREAMS-1:0] parked_r;
  logic [TX_STREAMS-1:0] placed_r;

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
  logic [TX_STREAMS-1:0] abs_lift;
  logic [TX_STREAMS-1:0] release_blocking;
  logic [TX_STREAMS-1:0] abs_follow;
  logic [TX_STREAMS-1:0] abs_follow_far;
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
  gen_row_t                  g1_row;
  logic                      com_read_valid;
  logic     [  TX_SID_W-1:0] com_read_row;

  // COMMANDS
  logic                      start_apply;
  logic                      stop_apply;
  logic                      start_wait;
  logic                      cmd_hold;
  logic     [TX_STREAMS-1:0] start_mask;
  logic     [TX_STREAMS-1:0] stop_mask;
  stime_t                    start_key;
  logic     [TX_STREAMS-1:0] start_absolute;
  logic     [TX_STREAMS-1:0] start_timed;
  logic     [TX_STREAMS-1:0] cfg_timed;
  kill_t                     kill;
  logic                      time_stop;
  logic     [  TX_SID_W-1:0] time_stop_stream;
  logic                      repark;
  logic     [  TX_SID_W-1:0] repark_stream;

  vt_sched_exec u_exec (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stime           (i_stime),
      .i_cmd             (i_cmd),
      .o_cmd_ready       (o_cmd_ready),
      .i_commit          (i_commit),
      .i_running         (running_r),
      .i_stale           (stale_r),
      .i_startable       (startable_r),
      .i_cfg_absolute    (cfg_absolute),
      .i_cfg_timed       (cfg_timed),
      .i_time_stop       (time_stop),
      .i_time_stop_stream(time_stop_stream),
      .i_repark          (repark),
      .i_repark_stream   (repark_stream),
      .o_start_apply     (start_apply),
      .o_stop_apply      (stop_apply),
      .o_start_wait      (start_wait),
      .o_cmd_hold        (cmd_hold),
      .o_start           (start_mask),
      .o_stop            (stop_mask),
      .o_start_key       (start_key),
      .o_start_absolute  (start_absolute),
      .o_start_timed     (start_timed),
      .o_kill            (kill)
  );

  // Schedule time of the last commit, the clamp of each stream's first frame
  // after it
  stime_t commit_stime_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_stime_r <= '0;
    end else if (i_commit) begin
      commit_stime_r <= i_stime;
    end
  end

  // TABLE REFRESH
  // After a reset and after every commit, every row of the active bank is
  // read into the configuration cache. A running stream is regenerated from
  // its committed state when its row arrives. A visit of the timed start and
  // stop takes effect VISIT_LAT cycles after its table grant, after the read
  // and the eight stages of the time converter.
  localparam int VISIT_LAT = TBL_RD_LAT + 8;

  logic     [TX_SID_W-1:0] rsp_row;
  logic                    rsp_accept;
  cfg_t                    rsp_cfg;
  com_row_t                rsp_com;
  logic                    rsp_valid;

  vt_sched_sweep #(
      .VISIT_LAT(VISIT_LAT)
  ) u_sweep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (i_commit || jump_event),
      .i_wait      (i_jump_wait),
      .o_tbl_req   (o_tbl_req),
      .i_ready     (i_tbl_rsp.ready),
      .i_rvalid    (i_tbl_rsp.rvalid),
      .o_rsp_valid (rsp_valid),
      .o_rsp_row   (rsp_row),
      .o_next_valid(com_read_valid),
      .o_next_row  (com_read_row),
      .o_fill      (o_cache_fill)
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
  logic [TX_SID_W-1:0] pick_stream;
  logic                pick_try;
  logic                pick_valid;
  logic [         3:0] pick_from;
  logic [TX_SID_W-1:0] from_stream  [4];
  logic [         3:0] refill_take;
  logic [TX_SID_W-1:0] refill_stream[4];
  cfg_t                cfg_rdata;

  vt_sched_cfg_ram u_cfg_ram (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (rsp_accept),
      .i_waddr        (rsp_row),
      .i_wdata        (rsp_cfg),
      .i_pick_try     (pick_try),
      .i_pick_stream  (pick_stream),
      .i_pick_from    (pick_from),
      .i_from_stream  (from_stream),
      .i_refill_take  (refill_take),
      .i_refill_stream(refill_stream),
      .o_rdata        (cfg_rdata)
  );

  // LAUNCH QUEUE
  entry_t                queue_cand;
  logic                  ins_valid_r;
  entry_t                ins_entry_r;
  pend_t                 ins_pend_r;
  logic                  ins_apply;
  logic                  pop;
  logic                  head_valid;
  entry_t                head;
  logic                  head_bank;
  logic                  ins_bank;
  logic                  pend_write;

  // Stream of the head after a release in this cycle, for reads a cycle ahead
  logic                  next_valid;
  logic   [TX_SID_W-1:0] next_stream;

  vt_sched_queue u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cand         (queue_cand),
      .i_ins_valid    (pend_write),
      .i_ins          (ins_entry_r),
      .i_ins_bank     (ins_bank),
      .i_pop          (pop),
      .i_kill         (kill),
      .i_kill_absolute(abs_flush),
      .o_head_valid   (head_valid),
      .o_head         (head),
      .o_head_bank    (head_bank),
      .o_next_valid   (next_valid),
      .o_next_stream  (next_stream)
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
  logic                    timed_hit;

  // The command and time-stop terms are taken before the stale and startable
  // lookups and before their own hold, which changes nothing because the
  // release waits in either case. This keeps the command queue off the path
  // into the release.
  assign release_hold = cmd_hold || timed_hit || abs_placing || timed_hold;

  // An insert goes into the queue and its pending data into the RAM even
  // when a kill meets it, so that the kill stays off the queue's shift and
  // the RAM's bank choice. The queue marks such an entry killed.
  assign pend_write   = i_rst_n && ins_valid_r;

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
      .i_absolute     (abs_kind),
      .i_lift         (abs_lift),
      .i_follow       (abs_follow),
      .i_follow_far   (abs_follow_far),
      .o_blocking     (release_blocking),
      .i_head_valid   (head_valid),
      .i_head         (head),
      .i_head_bank    (head_bank),
      .i_ins_valid    (ins_valid_r),
      .i_ins_apply    (pend_write),
      .i_ins_entry    (ins_entry_r),
      .i_ins_pend     (ins_pend_r),
      .o_ins_bank     (ins_bank),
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
  logic                  place;
  logic   [TX_SID_W-1:0] place_stream;
  stime_t                place_key;

  vt_sched_timed #(
      .VISIT_LAT(VISIT_LAT)
  ) u_timed (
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
      .o_hold_hit     (timed_hit),
      .i_head_valid   (head_valid),
      .i_head_key     (head.key),
      .i_head_stream  (head.stream),
      .i_next_valid   (next_valid),
      .i_next_stream  (next_stream),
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
      .i_head_valid(head_valid),
      .i_head_key(head.key),
      .o_lift(abs_lift),
      .i_blocking(release_blocking),
      .o_follow(abs_follow),
      .o_follow_far(abs_follow_far),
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
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_can_generate (can_generate),
      .i_need         (need_r),
      .i_pop          (pop),
      .i_pop_stream   (head.stream),
      .i_kill         (kill),
      .o_pick_try     (pick_try),
      .o_pick_valid   (pick_valid),
      .o_pick_stream  (pick_stream),
      .o_pick_from    (pick_from),
      .o_from_stream  (from_stream),
      .o_refill_take  (refill_take),
      .o_refill_stream(refill_stream),
      .o_g1_valid     (g1_valid),
      .o_g1_stream    (g1_stream)
  );

  // GENERATE
  vt_sched_gen u_gen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stime     (i_stime),
      .i_mix       (i_mix),
      .i_valid     (g1_valid),
      .i_stream    (g1_stream),
      .i_cfg       (cfg_rdata),
      .i_fresh     (gen_fresh_r[g1_stream]),
      .i_key       (gen_key_r[g1_stream]),
      .i_exact     (gen_exact_r[g1_stream]),
      .i_commit_at (commit_stime_r),
      .i_row       (g1_row),
      .i_absolute  (abs_kind[g1_stream]),
      .i_timed     (timed_kind[g1_stream]),
      .i_tod_key   (g1_tod_key),
      .i_kill      (kill),
      .i_flush     (abs_flush),
      .o_seen      (g2_seen),
      .o_stream    (g2_stream),
      .o_apply     (g2_apply),
      .o_absolute  (g2_absolute),
      .o_next_fresh(g2_next_fresh),
      .o_next_key  (g2_next_key),
      .o_row       (g2_row),
      .o_cand      (queue_cand),
      .o_ins_valid (ins_valid_r),
      .o_ins_entry (ins_entry_r),
      .o_ins_pend  (ins_pend_r)
  );

  // GENERATION STATE
  vt_sched_gen_state u_gen_state (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pick_try    (pick_try),
      .i_pick_valid  (pick_valid),
      .i_pick_stream (pick_stream),
      .i_pick_from   (pick_from),
      .i_from_stream (from_stream),
      .i_read_stream (g1_stream),
      .o_read_row    (g1_row),
      .i_gen_write   (g2_apply),
      .i_gen_stream  (g2_stream),
      .i_gen_row     (g2_row),
      .i_regen_write (regen_write),
      .i_regen_stream(regen_row_r),
      .i_regen_row   (regen_row)
  );

  always_comb begin
    ins_apply = i_rst_n && ins_valid_r && !kill_hits(kill, ins_entry_r.stream) &&
        !(abs_flush && ins_entry_r.absolute);
  end

  // STREAM STATE
  vt_sched_stream_state u_stream_state (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_place           (place),
      .i_place_stream    (place_stream),
      .i_place_key       (place_key),
      .i_abs_place       (abs_place),
      .i_abs_place_stream(abs_place_stream),
      .i_abs_place_key   (abs_place_key),
      .i_pop             (pop),
      .i_pop_stream      (head.stream),
      .i_pick_valid      (pick_valid),
      .i_pick_stream     (pick_stream),
      .i_ins_valid       (ins_valid_r),
      .i_ins_apply       (ins_apply),
      .i_ins_stream      (ins_entry_r.stream),
      .i_ins_last        (ins_pend_r.last),
      .i_gen_apply       (g2_apply),
      .i_gen_stream      (g2_stream),
      .i_gen_absolute    (g2_absolute),
      .i_gen_next_fresh  (g2_next_fresh),
      .i_gen_next_key    (g2_next_key),
      .i_rel_valid       (rel_valid),
      .i_rel_stream      (rel_stream),
      .i_rel_key         (rel_key),
      .i_rel_last        (rel_last),
      .i_rel_first       (rel_first),
      .i_rsp_accept      (rsp_accept),
      .i_rsp_row         (rsp_row),
      .i_rsp_startable   (row_startable(i_tbl_rsp.rdata)),
      .i_regen_apply     (regen_apply),
      .i_regen_stream    (regen_row_r),
      .i_regen_action    (regen_action_r),
      .i_regen_fresh     (regen_fresh),
      .i_regen_key       (regen_key),
      .i_abs_kind        (abs_kind),
      .i_abs_done        (abs_done),
      .i_abs_flush       (abs_flush),
      .i_jump            (jump_event),
      .i_time_stop       (time_stop),
      .i_time_stop_stream(time_stop_stream),
      .i_repark          (repark),
      .i_repark_stream   (repark_stream),
      .i_stime           (i_stime),
      .i_start           (start_mask),
      .i_stop            (stop_mask),
      .i_start_key       (start_key),
      .i_commit          (i_commit),
      .o_running         (running_r),
      .o_stale           (stale_r),
      .o_startable       (startable_r),
      .o_gen_done        (gen_done_r),
      .o_need            (need_r),
      .o_queued          (queued_r),
      .o_gen_fresh       (gen_fresh_r),
      .o_gen_exact       (gen_exact_r),
      .o_gen_key         (gen_key_r),
      .o_com_any         (com_any_r),
      .o_com_key         (com_key_r),
      .o_placed          (placed_r)
  );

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

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_hold == (kill.valid || start_wait || abs_placing || timed_hold))
  else $error("vt_sched: early release hold differs from the command and stop terms");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && i_jump_wait |-> !head.absolute)
  else $error("vt_sched: absolute-time frame released while a SET or STEP waits");
`endif

endmodule
