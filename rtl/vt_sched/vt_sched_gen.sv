// Frame generator: the two stages from a picked stream to the queue insert.
module vt_sched_gen
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input stime_t i_stime,
    input mix_cfg_t i_mix,
    // Picked stream and its state
    input logic i_valid,
    input logic [TX_SID_W-1:0] i_stream,
    input cfg_t i_cfg,
    input logic i_fresh,
    input stime_t i_key,  // next key before the clamp
    input logic i_exact,  // first frame after a commit, clamped at the commit
    input stime_t i_commit_at,  // schedule time of the last commit
    input gen_row_t i_row,
    input logic i_absolute,
    input logic i_timed,
    input tod_t i_tod_key,
    // Removal
    input kill_t i_kill,
    input logic i_flush,  // absolute-time frames are removed
    // Second stage
    output logic o_seen,  // the stream was in the first stage, kept or not
    output logic [TX_SID_W-1:0] o_stream,
    output logic o_apply,
    output logic o_absolute,
    output logic o_next_fresh,
    output stime_t o_next_key,
    output gen_row_t o_row,
    output entry_t o_cand,
    // Insert
    output logic o_ins_valid,
    output entry_t o_ins_entry,
    output pend_t o_ins_pend
);

  // FIRST STAGE
  // Clamp, length, sequence, burst position and rate remainder
  stime_t                   g1_floor;
  stime_t                   g1_key;
  logic   [    COUNT_W-1:0] g1_index;
  logic   [      LEN_W-1:0] g1_len_raw;
  logic   [      LEN_W-1:0] g1_len_pick;
  logic   [     LFSR_W-1:0] g1_lfsr;
  logic   [        ACC_W:0] g1_rate;
  logic   [BURST_POS_W-1:0] g1_pos;
  logic   [    COUNT_W-1:0] g1_bursts;
  logic                     g1_burst_end;
  logic   [BURST_POS_W-1:0] g1_pos_next;
  logic   [    COUNT_W-1:0] g1_bursts_next;
  logic   [    COUNT_W-1:0] g1_count;
  logic                     g1_exhausted;
  logic                     g1_last;
  logic                     g1_gated;

  always_comb begin
    // The first frame after a commit is clamped at the commit, not when its
    // row comes back, so that its key does not depend on the sweep's order.
    g1_floor = i_exact ? i_commit_at : i_stime;
    g1_key = key_earlier(i_key, g1_floor) ? g1_floor : i_key;
    g1_len_raw = i_fresh ? i_cfg.len_a : i_row.len_raw;
    g1_lfsr = i_fresh ? lfsr_step(i_cfg.len_seed) : i_row.lfsr;
    g1_rate = rate_step(i_fresh ? '0 : i_row.acc, i_cfg.period_rem, i_cfg.period_den);
    g1_index = i_fresh ? '0 : i_row.index;

    g1_pos = i_fresh ? '0 : i_row.pos;
    g1_bursts = i_fresh ? '0 : i_row.bursts;
    g1_burst_end = i_cfg.burst && ((32'(g1_pos) + 1) >= 32'(i_cfg.burst_len));
    g1_pos_next = (i_cfg.burst && !g1_burst_end) ? g1_pos + 1'b1 : '0;
    g1_bursts_next = g1_burst_end ? g1_bursts + 1'b1 : g1_bursts;

    // Repeat counts bursts in burst mode and frames otherwise
    g1_count = i_cfg.burst ? g1_bursts : g1_index;
    g1_exhausted = (i_cfg.repeat_count != '0) && (g1_count >= i_cfg.repeat_count);
    g1_last      = (i_cfg.repeat_count != '0) && ((g1_count + 1'b1) == i_cfg.repeat_count) &&
        (!i_cfg.burst || g1_burst_end);

    // Absolute-time frames and frame 0 of a timed start wait for the time of day
    g1_gated = i_absolute || (i_timed && i_fresh);
  end

  vt_sched_len u_len (
      .i_clk     (i_clk),
      .i_mix     (i_mix),
      .i_len_mode(i_cfg.len_mode),
      .i_len_a   (i_cfg.len_a),
      .i_len_b   (i_cfg.len_b),
      .i_len_raw (g1_len_raw),
      .i_draw    (g1_lfsr[DRAW_W-1:0]),
      .o_len     (g1_len_pick)
  );

  // STAGE REGISTERS
  logic                        g2_valid_r;
  logic                        g2_seen_r;
  logic      [   TX_SID_W-1:0] g2_stream_r;
  stime_t                      g2_key_r;
  logic      [      LEN_W-1:0] g2_len_raw_r;
  logic      [      LEN_W-1:0] g2_len_pick_r;
  logic      [     LFSR_W-1:0] g2_lfsr_r;
  logic                        g2_burst_end_r;
  logic      [BURST_POS_W-1:0] g2_pos_next_r;
  logic      [    COUNT_W-1:0] g2_bursts_next_r;
  logic      [      SEQ_W-1:0] g2_seq_r;
  logic                        g2_carry_r;
  logic      [      ACC_W-1:0] g2_acc_r;
  logic      [    COUNT_W-1:0] g2_index_r;
  logic                        g2_last_r;
  step_cfg_t                   g2_cfg_r;
  logic                        g2_first_r;
  logic                        g2_gated_r;
  logic                        g2_absolute_r;
  tod_t                        g2_tod_key_r;
  logic                        g1_killed;

  assign g1_killed = kill_hits(i_kill, i_stream);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g2_valid_r <= 1'b0;
      g2_seen_r  <= 1'b0;
    end else begin
      g2_valid_r <= i_valid && !g1_exhausted && !g1_killed && !(i_flush && i_absolute);
      g2_seen_r  <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    g2_stream_r      <= i_stream;
    g2_key_r         <= g1_key;
    g2_len_raw_r     <= g1_len_raw;
    g2_len_pick_r    <= g1_len_pick;
    g2_lfsr_r        <= g1_lfsr;
    g2_burst_end_r   <= g1_burst_end;
    g2_pos_next_r    <= g1_pos_next;
    g2_bursts_next_r <= g1_bursts_next;
    g2_seq_r         <= i_fresh ? i_cfg.first_seq : i_row.seq;
    g2_carry_r       <= g1_rate[ACC_W];
    g2_acc_r         <= g1_rate[ACC_W-1:0];
    g2_index_r       <= g1_index;
    g2_last_r        <= g1_last;
    g2_cfg_r         <= step_cfg(i_cfg);
    g2_first_r       <= i_fresh;
    g2_gated_r       <= g1_gated;
    g2_absolute_r    <= i_absolute;
    g2_tod_key_r     <= g1_gated ? i_tod_key : '0;
  end

  // SECOND STAGE
  // Next key and length, broadcast compare
  logic       [LEN_W-1:0] g2_len;
  gen_state_t             g2_next;
  pend_t                  g2_pend;

  always_comb begin
    g2_len = clamp_len(g2_len_pick_r);
    o_apply = g2_valid_r && !kill_hits(i_kill, g2_stream_r) && !(i_flush && g2_absolute_r);
    g2_next = advance(
      g2_cfg_r,
      g2_key_r,
      g2_len,
      g2_len_raw_r,
      g2_seq_r,
      g2_carry_r,
      g2_acc_r,
      g2_index_r,
      g2_lfsr_r,
      g2_burst_end_r,
      g2_pos_next_r,
      g2_bursts_next_r
    );

    o_cand.key = g2_key_r;
    o_cand.stream = g2_stream_r;
    o_cand.slot = g2_index_r[0];
    o_cand.absolute = g2_absolute_r;

    g2_pend.first = g2_first_r;
    g2_pend.gated = g2_gated_r;
    g2_pend.absolute = g2_absolute_r;
    g2_pend.tod_key = g2_tod_key_r;
    g2_pend.seq = g2_seq_r;
    g2_pend.len = g2_len;
    g2_pend.len_raw = g2_len_raw_r;
    g2_pend.index = g2_index_r;
    g2_pend.last = g2_last_r;
    g2_pend.lfsr = g2_lfsr_r;
    g2_pend.pos = g2_pos_next_r;
    g2_pend.bursts = g2_bursts_next_r;

    o_row.len_raw = g2_next.len_raw;
    o_row.seq = g2_next.seq;
    o_row.acc = g2_next.acc;
    o_row.index = g2_next.index;
    o_row.lfsr = g2_next.lfsr;
    o_row.pos = g2_next.pos;
    o_row.bursts = g2_next.bursts;
  end

  assign o_seen       = g2_seen_r;
  assign o_stream     = g2_stream_r;
  assign o_absolute   = g2_absolute_r;
  assign o_next_fresh = g2_next.fresh;
  assign o_next_key   = g2_next.key;

  // INSERT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ins_valid <= 1'b0;
    end else begin
      o_ins_valid <= o_apply;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ins_entry <= o_cand;
    o_ins_pend  <= g2_pend;
  end

endmodule
