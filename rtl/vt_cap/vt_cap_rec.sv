// Capture record stage: verdict join, triggers, depths, headers and status.
module vt_cap_rec
  import vt_pkg::*;
  import vt_cap_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // host commands and configuration
    input  logic                          i_arm,
    input  logic                          i_stop,
    input  logic                          i_trigger,
    // verilator lint_off UNUSEDSIGNAL
    // The pattern belongs to the front end, and the gap, sequence, transmit
    // time and verdict stream to the analyzers.
    input  cap_cfg_t                      i_cfg,
    // decoder records of one word and the verdicts of lane 0
    input  logic                          i_rec_valid  [STAT_LANES],
    input  rx_rec_t                       i_rec        [STAT_LANES],
    input  seq_verdict_t                  i_verdict,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          i_range_err,
    // front end
    input  logic                          i_entry_valid,
    input  cap_entries_t                  i_entry,
    output logic                          o_entry_pop,
    input  logic         [   ALLOC_W-1:0] i_alloc,
    output logic         [  CREDIT_W-1:0] o_credits,
    output logic                          o_run,
    output logic         [     TAG_W-1:0] o_tag,
    output logic                          o_restart,
    // header writes
    output logic                          o_hdr_valid,
    output logic         [RING_COL_W-1:0] o_hdr_pos,
    output logic         [     HDR_W-1:0] o_hdr_data,
    input  logic                          i_hdr_grant,
    // status
    output cap_stat_t                     o_stat
);

  localparam int LANE_N = STAT_LANES;

  // RECORD DELAY
  // The records wait for the sequence verdict of lane 0, which is registered
  // on entry. The latency verdict comes one cycle earlier and waits one cycle
  // more. Later lanes are runts and carry no verdict or signature.
  localparam int JOIN_LAG = SEQ_LAG + 1;
  localparam int RANGE_WAIT = JOIN_LAG - LAT_LAG;

  cap_rec_t                      part                                   [  LANE_N];
  logic                          rec_valid_r                            [JOIN_LAG] [LANE_N];
  cap_rec_t                      rec_r                                  [JOIN_LAG] [LANE_N];
  logic         [RANGE_WAIT-1:0] range_err_r;
  // verilator lint_off UNUSEDSIGNAL
  seq_verdict_t                  verdict_r;  // the stream is not needed
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      part[lane].len      = i_rec[lane].len;
      part[lane].rx_ts    = i_rec[lane].rx_ts;
      part[lane].fcs_err  = i_rec[lane].fcs_err;
      part[lane].runt     = (lane != 0) || i_rec[lane].runt;
      part[lane].oversize = i_rec[lane].oversize;
      part[lane].code_err = i_rec[lane].code_err;
      part[lane].sig_ok   = (lane == 0) && i_rec[lane].sig_ok;
      part[lane].stream   = (lane == 0) ? i_rec[lane].stream : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '{default: 1'b0};
      verdict_r   <= '0;
    end else begin
      rec_valid_r[0] <= i_rec_valid;
      for (int stage = 1; stage < JOIN_LAG; stage++) begin
        rec_valid_r[stage] <= rec_valid_r[stage-1];
      end
      verdict_r <= i_verdict;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r[0] <= part;
    for (int stage = 1; stage < JOIN_LAG; stage++) begin
      rec_r[stage] <= rec_r[stage-1];
    end
    range_err_r <= RANGE_WAIT'({range_err_r, i_range_err});
  end

  // JOIN
  logic      join_valid[LANE_N];
  cap_rec_t  joined    [LANE_N];
  cap_item_t item      [LANE_N];
  logic      item_push [LANE_N];

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      join_valid[lane] = rec_valid_r[JOIN_LAG-1][lane];
      joined[lane] = rec_r[JOIN_LAG-1][lane];
      item[lane] = '0;
      item[lane].tag = i_entry[lane].tag;
      item[lane].pos = i_entry[lane].pos;
      item[lane].match = i_entry[lane].match;
      item[lane].rec = joined[lane];
      item[lane].seq_class = SEQ_NONE;
      if (lane == 0 && !joined[lane].runt) begin
        item[lane].seq_class = verdict_r.cls;
        item[lane].lost = (verdict_r.cls == SEQ_IN_ORDER) && (verdict_r.lost_added != '0);
        item[lane].range_err = range_err_r[RANGE_WAIT-1];
      end
      item_push[lane] = join_valid[lane] && i_entry[lane].credit;
    end
  end

  assign o_entry_pop = join_valid[0];

  // RECORD QUEUE
  // The frames of one word join together and are judged one a cycle, in
  // lane order. Every queued record holds a credit, so the queue never
  // overflows.
  localparam int ITEM_COUNT_W = $clog2(CREDITS + 1);

  logic                         judge_valid;
  cap_item_t                    judged;
  logic      [ITEM_COUNT_W-1:0] item_count;

  vt_cap_queue #(
      .WIDTH ($bits(cap_item_t)),
      .DEPTH (CREDITS),
      .PUSH_N(LANE_N)
  ) u_items (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (item_push),
      .i_data (item),
      .o_valid(judge_valid),
      .i_pop  (judge_valid),
      .o_data (judged),
      .o_count(item_count)
  );

  // JUDGE
  logic [   CLASS_N-1:0] classes;
  logic [     LEN_W-1:0] stored;
  logic [RING_COL_W-1:0] size;
  logic [  RING_COL_W:0] end_pos;

  assign stored  = (judged.rec.len < i_cfg.slice) ? judged.rec.len : i_cfg.slice;
  assign size    = RING_COL_W'(HDR_COLS) + RING_COL_W'((stored + LEN_W'(COL_BYTES - 1)) >> 3);
  assign end_pos = {1'b0, judged.pos} + {1'b0, size};

  always_comb begin
    classes = '0;
    classes[CLASS_FCS] = judged.rec.fcs_err;
    classes[CLASS_RUNT] = judged.rec.runt;
    classes[CLASS_OVERSIZE] = judged.rec.oversize;
    classes[CLASS_CODE] = judged.rec.code_err;
    classes[CLASS_LOST] = judged.lost;
    classes[CLASS_DUPLICATE] = (judged.seq_class == SEQ_DUPLICATE);
    classes[CLASS_REORDERED] = (judged.seq_class == SEQ_REORDERED);
    classes[CLASS_LATE] = (judged.seq_class == SEQ_LATE);
    classes[CLASS_LAT_RANGE] = judged.range_err;
    classes[CLASS_MATCH] = judged.match && ({1'b0, judged.rec.len} >= i_cfg.match_need);
  end

  // RUN STATE
  logic                  run_r;  // records are written
  logic                  stop_r;  // stopped since the last ARM
  logic                  triggered_r;
  logic                  host_pending_r;
  logic                  wrapped_r;
  logic [     TAG_W-1:0] tag_r;
  logic [   COUNT_W-1:0] records_r;
  logic [    POST_W-1:0] post_done_r;
  logic [RING_COL_W-1:0] write_pos_r;
  logic [RING_COL_W-1:0] trig_pos_r;
  logic [   COUNT_W-1:0] trig_index_r;
  logic [   COUNT_W-1:0] skip_busy_r;
  logic                  restart_r;

  logic                  kept;
  logic [   ALLOC_W-1:0] busy_count;
  logic                  trig_hit;
  logic                  post_stop;
  logic                  host_stop;
  logic                  stop_now;
  logic [   COUNT_W-1:0] records_next;

  assign kept = judge_valid && !i_arm && run_r && (judged.tag == tag_r);

  always_comb begin
    busy_count = '0;
    for (int lane = 0; lane < LANE_N; lane++) begin
      if (join_valid[lane] && !i_arm && run_r && i_entry[lane].busy && (i_entry[lane].tag == tag_r)) begin
        busy_count = busy_count + 1'b1;
      end
    end
  end

  assign trig_hit = kept && !triggered_r && (records_r >= COUNT_W'(i_cfg.pre)) &&
      ((|(classes & i_cfg.trig_mask)) || host_pending_r);
  assign post_stop = kept && ((trig_hit && (i_cfg.post == '0)) ||
      (triggered_r && (post_done_r + 1'b1 == i_cfg.post)));
  assign host_stop = i_stop && !i_arm && run_r;
  assign stop_now = post_stop || host_stop;
  assign records_next = records_r + COUNT_W'(kept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      stop_r         <= 1'b0;
      triggered_r    <= 1'b0;
      host_pending_r <= 1'b0;
      wrapped_r      <= 1'b0;
      tag_r          <= '0;
      records_r      <= '0;
      post_done_r    <= '0;
      write_pos_r    <= '0;
      trig_pos_r     <= '0;
      trig_index_r   <= '0;
      skip_busy_r    <= '0;
      restart_r      <= 1'b0;
    end else begin
      restart_r <= i_arm;
      if (i_arm) begin
        run_r          <= 1'b1;
        stop_r         <= 1'b0;
        triggered_r    <= 1'b0;
        host_pending_r <= 1'b0;
        wrapped_r      <= 1'b0;
        tag_r          <= tag_r + 1'b1;
        records_r      <= '0;
        post_done_r    <= '0;
        write_pos_r    <= '0;
        trig_pos_r     <= '0;
        trig_index_r   <= '0;
        skip_busy_r    <= '0;
      end else begin
        records_r <= records_next;
        if (kept) begin
          write_pos_r <= end_pos[RING_COL_W-1:0];
          if (end_pos[RING_COL_W]) begin
            wrapped_r <= 1'b1;
          end
        end
        if (trig_hit) begin
          triggered_r    <= 1'b1;
          host_pending_r <= 1'b0;
          trig_pos_r     <= judged.pos;
          trig_index_r   <= records_r;
        end else if (i_trigger && run_r && !triggered_r) begin
          host_pending_r <= 1'b1;
        end
        if (kept && triggered_r) begin
          post_done_r <= post_done_r + 1'b1;
        end
        if (stop_now) begin
          run_r  <= 1'b0;
          stop_r <= 1'b1;
        end
        skip_busy_r <= skip_busy_r + COUNT_W'(busy_count);
      end
    end
  end

  assign o_run     = run_r;
  assign o_tag     = tag_r;
  assign o_restart = restart_r;

  // RECORD START HISTORY
  // Record r started at hist[r mod 2048]. The first record kept is looked up
  // once, at the trigger or at a STOP without one. The lookup is registered
  // and read in the next cycle, after the RAM holds the record of this cycle.
  // The RAM has one port and the lookup takes it, so a record kept in that
  // cycle is not written. Nothing of the run reads the history after its
  // lookup, and with PRE = 2047 the dropped write is the one that would have
  // overwritten the start wanted.
  logic                  hist_we;
  logic                  hist_re;
  logic [RING_COL_W-1:0] hist_rdata;
  logic [    HIST_W-1:0] first_index;
  logic                  past_pre;  // at least PRE records before this one
  logic [    HIST_W-1:0] back_pre;  // PRE records before this one
  logic [    HIST_W-1:0] stop_first;
  logic [    HIST_W-1:0] stop_first_kept;
  logic                  look_r;
  logic [    HIST_W-1:0] look_index_r;
  logic                  look_bypass_r;
  logic [RING_COL_W-1:0] look_pos_r;
  logic                  load_r;
  logic                  load_bypass_r;
  logic [RING_COL_W-1:0] load_pos_r;
  logic [RING_COL_W-1:0] first_pos_r;

  always_comb begin
    // Both stop cases are worked out from the count before this cycle's
    // record, so that only the final choice waits for it.
    past_pre = (records_r[COUNT_W-1:HIST_W] != '0) || (records_r[HIST_W-1:0] >= HIST_W'(i_cfg.pre));
    back_pre = records_r[HIST_W-1:0] - HIST_W'(i_cfg.pre);
    stop_first = past_pre ? back_pre : '0;
    stop_first_kept = past_pre ? back_pre + 1'b1 : '0;
    if (trig_hit) begin
      first_index = back_pre;
    end else if (kept) begin
      first_index = stop_first_kept;
    end else begin
      first_index = stop_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_r <= 1'b0;
      load_r <= 1'b0;
      first_pos_r <= '0;
    end else begin
      look_r <= !i_arm && (trig_hit || (host_stop && !triggered_r));
      load_r <= look_r && !i_arm;
      if (i_arm) begin
        first_pos_r <= '0;
      end else if (load_r) begin
        first_pos_r <= load_bypass_r ? load_pos_r : hist_rdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    look_index_r  <= first_index;
    // No record to keep before the stop, so the first is the write position.
    look_bypass_r <= !trig_hit && ((i_cfg.pre == '0) || ((records_r == '0) && !kept));
    look_pos_r    <= kept ? end_pos[RING_COL_W-1:0] : write_pos_r;
    load_bypass_r <= look_bypass_r;
    load_pos_r    <= look_pos_r;
  end

  // Both enables are held low in reset, so the RAM never sees them unknown.
  assign hist_re = i_rst_n && look_r && !look_bypass_r;
  assign hist_we = i_rst_n && kept && !hist_re;

  vt_ram_1p #(
      .WIDTH(RING_COL_W),
      .DEPTH(HIST_DEPTH)
  ) u_hist (
      .i_clk  (i_clk),
      .i_en   (hist_we || hist_re),
      .i_we   (hist_we),
      .i_addr (hist_re ? look_index_r : records_r[HIST_W-1:0]),
      .i_wdata(judged.pos),
      .o_rdata(hist_rdata)
  );

  // HEADER
  logic [HDR_W-1:0] header;
  logic [     31:0] hdr_len_word;
  logic [     31:0] hdr_info_word;

  always_comb begin
    hdr_len_word = '0;
    hdr_len_word[LEN_W-1:0] = judged.rec.len;
    hdr_len_word[14] = judged.lost;
    hdr_len_word[15] = classes[CLASS_LAT_RANGE];
    hdr_len_word[16+:LEN_W] = stored;
    hdr_len_word[30] = trig_hit;

    hdr_info_word = '0;
    hdr_info_word[15:0] = judged.rec.stream;
    hdr_info_word[23:16] = judged.rec.rx_ts.frac;
    hdr_info_word[24] = judged.rec.fcs_err;
    hdr_info_word[25] = judged.rec.runt;
    hdr_info_word[26] = judged.rec.oversize;
    hdr_info_word[27] = judged.rec.code_err;
    hdr_info_word[28] = judged.rec.sig_ok;
    hdr_info_word[31:29] = judged.seq_class;

    header = {hdr_info_word, hdr_len_word, judged.rec.rx_ts.ns, judged.rec.rx_ts.sec};
  end

  // HEADER QUEUE
  // Every record that took ring space holds a credit until its header is in
  // the ring or it is dropped, so the queue never overflows.
  localparam int QUEUE_COUNT_W = $clog2(CREDITS + 1);

  cap_hdr_t                     queue_in;
  cap_hdr_t                     queue_head;
  logic                         queue_valid;
  logic                         queue_pop;
  logic     [QUEUE_COUNT_W-1:0] queue_count;
  logic                         queue_ready;

  assign queue_in = '{tag: tag_r, pos: judged.pos, data: header};

  vt_fifo #(
      .WIDTH($bits(cap_hdr_t)),
      .DEPTH(CREDITS)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(kept),
      .o_ready(queue_ready),
      .i_data (queue_in),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  // The head waits in a register, so the ring's bank choice starts from a
  // flip-flop. Headers of an earlier run are dropped without a write.
  logic     out_valid_r;
  cap_hdr_t out_r;
  logic     out_stale;
  logic     out_pop;

  assign out_stale   = (out_r.tag != tag_r) || !(run_r || stop_r);
  assign out_pop     = out_valid_r && (out_stale || i_hdr_grant);
  assign queue_pop   = queue_valid && (!out_valid_r || out_pop);
  assign o_hdr_valid = out_valid_r && !out_stale;
  assign o_hdr_pos   = out_r.pos;
  assign o_hdr_data  = out_r.data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (queue_pop) begin
      out_valid_r <= 1'b1;
    end else if (out_pop) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      out_r <= queue_head;
    end
  end

  // CREDITS
  logic [CREDIT_W-1:0] outstanding_r;
  logic                drop;

  assign drop = judge_valid && !kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + CREDIT_W'(i_alloc) - CREDIT_W'(drop) - CREDIT_W'(out_pop);
    end
  end

  assign o_credits = CREDIT_W'(CREDITS) - outstanding_r;

  // STATUS
  // STOPPED shows once the last headers are in the ring and the front end has
  // written its last bytes, and the first record kept is known by then.
  localparam int SETTLE = 4;

  logic [SETTLE-1:0] settle_r;
  logic [       1:0] triggered_wait_r;
  logic              triggered_shown_r;
  logic              stopped_shown;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r          <= '0;
      triggered_wait_r  <= '0;
      triggered_shown_r <= 1'b0;
    end else begin
      settle_r          <= i_arm ? '0 : {settle_r[SETTLE-2:0], stop_r};
      triggered_wait_r  <= i_arm ? '0 : {triggered_wait_r[0], triggered_r};
      triggered_shown_r <= triggered_wait_r[1] && !i_arm;
    end
  end

  assign stopped_shown = stop_r && settle_r[SETTLE-1] && (item_count == '0) && (queue_count == '0) &&
      !out_valid_r;

  always_comb begin
    o_stat                 = '0;
    o_stat.flags.armed     = run_r || (stop_r && !stopped_shown);
    o_stat.flags.triggered = triggered_shown_r;
    o_stat.flags.stopped   = stopped_shown;
    o_stat.flags.wrapped   = wrapped_r;
    o_stat.trig_pos        = trig_pos_r;
    o_stat.first_pos       = first_pos_r;
    o_stat.write_pos       = write_pos_r;
    o_stat.records         = records_r;
    o_stat.trig_index      = trig_index_r;
    o_stat.skip_busy       = skip_busy_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_valid[0] |-> i_entry_valid)
  else $error("vt_cap_rec: decoder record without a front-end frame");
  for (genvar lane = 0; lane < LANE_N; lane++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        join_valid[0] && (i_entry[lane].credit || i_entry[lane].busy) |-> join_valid[lane])
    else $error("vt_cap_rec: front-end frame without a decoder record");
    if (lane > 0) begin : g_later
      assert property (@(posedge i_clk) disable iff (!i_rst_n) join_valid[lane] |-> join_valid[lane-1])
      else $error("vt_cap_rec: decoder lanes out of order");
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdict_r.valid |-> join_valid[0] && !joined[0].runt)
  else $error("vt_cap_rec: sequence verdict without its record");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_valid[0] && !joined[0].runt |-> verdict_r.valid)
  else $error("vt_cap_rec: record without its sequence verdict");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept |-> judged.pos == write_pos_r)
  else $error("vt_cap_rec: record does not start where the last one ended");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept |-> queue_ready)
  else $error("vt_cap_rec: header queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= CREDIT_W'(CREDITS))
  else $error("vt_cap_rec: more records in flight than credits");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(run_r && stop_r))
  else $error("vt_cap_rec: running and stopped");

  // Depths and ring pointers
  // A shadow of every record start since the ARM, with the columns kept
  // before it, gives the oldest record that the ring must hold. The span check
  // applies only where the host keeps PRE + POST + 2 records within 61,440
  // bytes.
  localparam int KEPT_COLS = 7680;

  logic [RING_COL_W-1:0] start_shadow   [HIST_DEPTH];
  logic [          31:0] total_shadow   [HIST_DEPTH];
  logic [          31:0] total_cols_r;
  logic [RING_COL_W-1:0] first_expect_r;
  logic [          31:0] first_total_r;
  logic [   COUNT_W-1:0] shadow_records;
  logic [   COUNT_W-1:0] shadow_first;
  logic                  first_known;
  logic                  host_rule;

  assign shadow_records = records_next;
  assign shadow_first = (shadow_records > COUNT_W'(i_cfg.pre)) ? shadow_records - COUNT_W'(i_cfg.pre) : '0;
  assign first_known = o_stat.flags.triggered || o_stat.flags.stopped;
  assign host_rule = (32'(i_cfg.pre) + 32'(i_cfg.post) + 32'd2) *
      (32'(HDR_COLS) + ((32'(i_cfg.slice) + 32'd7) >> 3)) <= 32'(KEPT_COLS);

  always_ff @(posedge i_clk) begin
    if (kept) begin
      start_shadow[records_r[HIST_W-1:0]] <= judged.pos;
      total_shadow[records_r[HIST_W-1:0]] <= total_cols_r;
    end
    if (!i_rst_n || i_arm) begin
      total_cols_r   <= '0;
      first_expect_r <= '0;
      first_total_r  <= '0;
    end else begin
      if (kept) begin
        total_cols_r <= total_cols_r + 32'(size);
      end
      if (trig_hit && (i_cfg.pre == '0)) begin
        first_expect_r <= judged.pos;
        first_total_r  <= total_cols_r;
      end else if (trig_hit) begin
        first_expect_r <= start_shadow[back_pre];
        first_total_r  <= total_shadow[back_pre];
      end else if (host_stop && !triggered_r) begin
        if ((i_cfg.pre == '0) || (shadow_records == '0)) begin
          first_expect_r <= kept ? end_pos[RING_COL_W-1:0] : write_pos_r;
          first_total_r  <= total_cols_r + (kept ? 32'(size) : '0);
        end else if (kept && (shadow_first == records_r)) begin
          first_expect_r <= judged.pos;
          first_total_r  <= total_cols_r;
        end else begin
          first_expect_r <= start_shadow[shadow_first[HIST_W-1:0]];
          first_total_r  <= total_shadow[shadow_first[HIST_W-1:0]];
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) triggered_r |-> trig_index_r >= COUNT_W'(i_cfg.pre))
  else $error("vt_cap_rec: trigger record before PRE");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      triggered_r && run_r |-> records_r <= trig_index_r + COUNT_W'(i_cfg.post))
  else $error("vt_cap_rec: record kept past POST");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_stop && !i_arm |=> records_r == trig_index_r + COUNT_W'(i_cfg.post) + 1'b1)
  else $error("vt_cap_rec: stopped before POST records");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      triggered_r |-> records_r <= trig_index_r + COUNT_W'(i_cfg.post) + 1'b1)
  else $error("vt_cap_rec: more than POST records after the trigger");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat.flags.triggered && (records_r - trig_index_r < COUNT_W'(HIST_DEPTH)) |->
      trig_pos_r == start_shadow[trig_index_r[HIST_W-1:0]])
  else $error("vt_cap_rec: trigger position is not the trigger record");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kept |-> 32'(size) <= 32'(HDR_COLS) + ((32'(i_cfg.slice) + 32'd7) >> 3))
  else $error("vt_cap_rec: record longer than the slice");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_known |-> first_pos_r == first_expect_r)
  else $error("vt_cap_rec: first position is not the oldest record kept");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_known && host_rule |-> (total_cols_r - first_total_r <= 32'(KEPT_COLS)) &&
      (RING_COL_W'(write_pos_r - first_pos_r) == RING_COL_W'(total_cols_r - first_total_r)))
  else $error("vt_cap_rec: write position came round to the oldest record kept");
`endif

endmodule
