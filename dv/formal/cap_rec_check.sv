// Formal harness of the capture record stage: pre- and post-trigger depths and the ring pointers.
module cap_rec_check
  import vt_pkg::*;
  import vt_cap_pkg::*;
#(
    parameter int WATCH_W = 5
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_arm,
    input logic                       i_stop,
    input logic                       i_trigger,
    input cap_cfg_t                   i_cfg,                    // taken at ARM
    input logic                       i_rec_valid[STAT_LANES],
    input rx_rec_t                    i_rec      [STAT_LANES],
    input seq_verdict_t               i_verdict,
    input logic                       i_range_err,
    input cap_entries_t               i_entry,
    input logic                       i_hdr_grant,
    input logic         [WATCH_W-1:0] i_watch                   // record number followed
);

  localparam int PRE_MAX = HIST_DEPTH - 1;
  localparam int POST_MAX = 3;

  cap_cfg_t                   cfg_r;
  logic                       entry_pop;
  logic                       run;
  logic      [     TAG_W-1:0] tag;
  logic                       restart;
  logic                       hdr_valid;
  logic      [RING_COL_W-1:0] hdr_pos;
  logic      [     HDR_W-1:0] hdr_data;
  logic      [  CREDIT_W-1:0] credits;
  cap_stat_t                  stat;

  vt_cap_rec u_rec (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_arm        (i_arm),
      .i_stop       (i_stop),
      .i_trigger    (i_trigger),
      .i_cfg        (cfg_r),
      .i_rec_valid  (i_rec_valid),
      .i_rec        (i_rec),
      .i_verdict    (i_verdict),
      .i_range_err  (i_range_err),
      .i_entry_valid(u_rec.join_valid[0]),
      .i_entry      (i_entry),
      .o_entry_pop  (entry_pop),
      .i_alloc      ('0),
      .o_credits    (credits),
      .o_run        (run),
      .o_tag        (tag),
      .o_restart    (restart),
      .o_hdr_valid  (hdr_valid),
      .o_hdr_pos    (hdr_pos),
      .o_hdr_data   (hdr_data),
      .i_hdr_grant  (i_hdr_grant),
      .o_stat       (stat)
  );

  // RESET IN THE FIRST CYCLE
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // CONFIGURATION
  logic [LEN_W-1:0] size_max;  // columns of a record of the longest slice

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (i_arm) begin
      cfg_r <= i_cfg;
    end
  end

  assign size_max = ((cfg_r.slice + LEN_W'(COL_BYTES - 1)) >> 3) + LEN_W'(HDR_COLS);

  // FOLLOWED RECORD STATE
  logic [   WATCH_W-1:0] watch_r;
  logic                  seen_r;
  logic [RING_COL_W-1:0] seen_pos_r;
  logic [   COUNT_W-1:0] since_r;  // records kept from it on
  logic                  host_stopped_r;
  logic [RING_COL_W-1:0] size;

  // FRONT END
  // Records come one a word. Every record kept starts where the last one
  // ended, as the front end places them, and the record queue holds no more
  // records than credits.
  logic [           3:0] pushes;

  always_comb begin
    pushes = '0;
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      pushes = pushes + 4'(u_rec.item_push[lane]);
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_arm) begin
      assume (i_cfg.pre <= PRE_W'(PRE_MAX));
      assume (i_cfg.post <= POST_W'(POST_MAX));
      assume (i_cfg.slice <= LEN_W'(9216));
    end
    for (int lane = 1; lane < STAT_LANES; lane++) begin
      assume (!i_rec_valid[lane]);
    end
    for (int lane = 0; lane < STAT_LANES; lane++) begin
      assume (!(i_entry[lane].credit && i_entry[lane].busy));

      // fields that only reach the header
      assume (i_rec[lane].gap == '0);
      assume (i_rec[lane].rx_ts == '0);
      assume (i_rec[lane].stream == '0);
      assume (i_rec[lane].seq == '0);
      assume (i_rec[lane].tx_ts == '0);
    end
    assume (i_verdict.stream == '0);
    assume (i_cfg.slot_data == '0);
    assume (i_cfg.slot_mask == '0);
    if (u_rec.kept) begin
      assume (u_rec.judged.pos == u_rec.write_pos_r);
    end
    assume (32'(u_rec.item_count) + 32'(pushes) <= CREDITS + 1);
    if (started_r) begin
      assume (i_watch == watch_r);
    end
  end

  // FOLLOWED RECORD
  // One record number is chosen freely, and the harness keeps its start and
  // counts the records kept from it on.

  assign size = u_rec.size;

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
    if (!i_rst_n || i_arm) begin
      seen_r         <= 1'b0;
      since_r        <= '0;
      host_stopped_r <= 1'b0;
    end else begin
      if (u_rec.kept && (u_rec.records_r == 32'(watch_r))) begin
        seen_r     <= 1'b1;
        seen_pos_r <= u_rec.judged.pos;
        since_r    <= COUNT_W'(1);
      end else if (u_rec.kept && seen_r) begin
        since_r <= since_r + 1'b1;
      end
      if (u_rec.host_stop) begin
        host_stopped_r <= 1'b1;
      end
    end
  end

  // PROPERTIES
  logic [COUNT_W-1:0] trig_index;
  logic [COUNT_W-1:0] records;
  logic [COUNT_W-1:0] pre;
  logic [COUNT_W-1:0] post;
  logic [COUNT_W-1:0] first_index;
  logic               first_known;
  logic               first_empty;

  assign trig_index = u_rec.trig_index_r;
  assign records = u_rec.records_r;
  assign pre = COUNT_W'(cfg_r.pre);
  assign post = COUNT_W'(cfg_r.post);

  // The oldest record kept: PRE before the trigger record, or the last
  // min(PRE, N) of N records at a STOP without a trigger.
  always_comb begin
    first_known = stat.flags.triggered || stat.flags.stopped;
    first_empty = 1'b0;
    if (u_rec.triggered_r) begin
      first_index = trig_index - pre;
    end else if (records >= pre) begin
      first_index = records - pre;
      first_empty = (pre == '0);
    end else begin
      first_index = '0;
      first_empty = (records == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n && !i_arm) begin
      // trigger record and post-trigger depth
      if (u_rec.triggered_r) begin
        assert (trig_index >= pre);
      end
      if (u_rec.triggered_r && u_rec.run_r) begin
        assert (records <= trig_index + post);
      end
      if (u_rec.triggered_r && u_rec.stop_r && !host_stopped_r) begin
        assert (records == trig_index + post + 1);
      end

      // no record is longer than one of the longest slice
      if (u_rec.kept) begin
        assert (LEN_W'(size) <= size_max);
      end

      // trigger and first positions
      if (stat.flags.triggered && (trig_index == COUNT_W'(watch_r))) begin
        assert (seen_r && (stat.trig_pos == seen_pos_r));
      end
      if (first_known && first_empty) begin
        assert (stat.first_pos == stat.write_pos);
      end
      if (first_known && !first_empty && (first_index == COUNT_W'(watch_r))) begin
        assert (seen_r);
        assert (stat.first_pos == seen_pos_r);

        // the ring holds exactly the records from there on
        assert (since_r == records - first_index);
        assert (since_r <= pre + post + 1);
      end
    end
  end

endmodule
