// Regeneration of a stream from its committed state when its table row arrives.
module vt_sched_regen
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_commit,
    // Accepted row with the stream's committed state
    input  logic                    i_valid,
    input  logic     [TX_SID_W-1:0] i_stream,
    input  cfg_t                    i_cfg,
    input  com_row_t                i_com,
    input  logic                    i_running,
    input  logic                    i_any,        // a frame was released since the start
    input  stime_t                  i_key,        // last released key, or the first key
    // One cycle later
    output logic                    o_valid,
    output logic     [TX_SID_W-1:0] o_stream,
    output refresh_e                o_action,
    output logic                    o_fresh,
    output stime_t                  o_key,
    output logic                    o_row_write,
    output gen_row_t                o_row
);

  // ACTION
  logic     [COUNT_W-1:0] released;
  refresh_e               action;
  logic     [    ACC_W:0] rem_less;  // with the borrow on top
  logic                   carry;

  always_comb begin
    released = i_any ? (i_cfg.burst ? i_com.bursts : i_com.released) : '0;
    rem_less = {1'b0, i_cfg.period_rem} - {1'b0, i_cfg.period_den};
    carry    = (i_cfg.period_den != '0) && !rem_less[ACC_W];
    if (!i_running) begin
      action = REFRESH_NONE;
    end else if ((i_cfg.repeat_count != '0) && (released >= i_cfg.repeat_count)) begin
      action = REFRESH_IDLE;
    end else if (!i_any) begin
      action = REFRESH_FRESH;
    end else begin
      action = REFRESH_ADVANCE;
    end
  end

  // REGENERATION STAGE
  logic                         valid_r;
  logic       [   TX_SID_W-1:0] stream_r;
  refresh_e                     action_r;
  stime_t                       key_r;
  logic       [      LEN_W-1:0] len_r;
  logic       [      LEN_W-1:0] len_raw_r;
  logic       [     LFSR_W-1:0] lfsr_r;
  logic       [BURST_POS_W-1:0] pos_r;
  logic       [    COUNT_W-1:0] bursts_r;
  logic                         burst_r;
  logic       [      SEQ_W-1:0] seq_r;
  logic       [    COUNT_W-1:0] released_r;
  step_cfg_t                    cfg_r;
  logic                         carry_r;
  logic       [      ACC_W-1:0] rem_r;
  logic       [      ACC_W-1:0] rem_less_r;
  logic       [      ACC_W-1:0] acc;
  gen_state_t                   next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    stream_r   <= i_stream;
    action_r   <= action;
    key_r      <= i_key;
    len_r      <= i_com.len;
    len_raw_r  <= i_com.len_raw;
    lfsr_r     <= i_com.lfsr;
    pos_r      <= i_com.pos;
    bursts_r   <= i_com.bursts;
    burst_r    <= i_cfg.burst;
    seq_r      <= i_com.seq;
    released_r <= i_com.released;
    cfg_r      <= step_cfg(i_cfg);
    carry_r    <= carry;
    rem_r      <= i_cfg.period_rem;
    rem_less_r <= rem_less[ACC_W-1:0];
  end

  // First rate step from a zero remainder. The carry selects the next
  // remainder a cycle late, which keeps its fan-out off the path from the
  // table response.
  assign acc = carry_r ? rem_less_r : rem_r;

  always_comb begin
    if (action_r == REFRESH_FRESH) begin
      next       = '0;
      next.fresh = 1'b1;
      next.key   = key_r;
    end else begin
      next = advance(
        cfg_r,
        key_r,
        len_r,
        len_raw_r,
        seq_r,
        carry_r,
        acc,
        released_r - 1'b1,
        lfsr_r,
        burst_r && (pos_r == '0),
        pos_r,
        bursts_r
      );
    end

    o_row.len_raw = next.len_raw;
    o_row.seq     = next.seq;
    o_row.acc     = next.acc;
    o_row.index   = next.index;
    o_row.lfsr    = next.lfsr;
    o_row.pos     = next.pos;
    o_row.bursts  = next.bursts;
  end

  // A commit in this cycle makes the row stale again.
  assign o_valid     = valid_r && !i_commit;
  assign o_stream    = stream_r;
  assign o_action    = action_r;
  assign o_fresh     = next.fresh;
  assign o_key       = next.key;
  assign o_row_write = i_rst_n && o_valid && (action_r == REFRESH_ADVANCE);

endmodule
