// Formal harness of the launch queue: sorted, and a tracked entry leaves once, a killed one never released.
module sched_queue_check
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input entry_t i_cand,
    input logic   i_ins_valid,
    input logic   i_ins_bank,
    input logic   i_pop,
    input kill_t  i_kill,
    input logic   i_kill_absolute,
    input logic   i_pick            // tracks the entry inserted in this cycle
);

  localparam int DEPTH = QUEUE_DEPTH;

  typedef enum logic [1:0] {
    IDLE,
    LIVE,
    KILLED,
    GONE
  } track_e;

  entry_t cand_r;
  logic o_head_valid;
  entry_t o_head;
  logic o_head_bank;
  logic o_next_valid;
  logic [TX_SID_W-1:0] o_next_stream;

  vt_sched_queue u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cand         (i_cand),
      .i_ins_valid    (i_ins_valid),
      .i_ins          (cand_r),
      .i_ins_bank     (i_ins_bank),
      .i_pop          (i_pop),
      .i_kill         (i_kill),
      .i_kill_absolute(i_kill_absolute),
      .o_head_valid   (o_head_valid),
      .o_head         (o_head),
      .o_head_bank    (o_head_bank),
      .o_next_valid   (o_next_valid),
      .o_next_stream  (o_next_stream)
  );

  // RESET IN THE FIRST CYCLE
  logic started_r = 1'b0;

  // The scheduler inserts nothing in the first cycle after a reset or a kill
  // of every entry, because the compare bits of that cycle are stale, and
  // drops a candidate that a kill met. A kill in the cycle of the insert
  // itself is allowed, and the entry goes in marked killed.
  logic no_insert_r;
  logic fresh_r;  // all entries cleared in the cycle before

  always_ff @(posedge i_clk) begin
    started_r   <= 1'b1;
    cand_r      <= i_cand;
    no_insert_r <= !i_rst_n || (i_kill.valid && i_kill.all) || kills(i_cand);
    fresh_r     <= !i_rst_n || (i_kill.valid && i_kill.all);
  end

  // KEY WINDOW
  // The modular key order is only an order for keys within a quarter of the
  // key range of each other, which the scheduler's lookahead keeps.
  function automatic logic near(input stime_t a, input stime_t b);
    stime_t difference;
    difference = a - b;
    return difference[STIME_W-1] == difference[STIME_W-2];
  endfunction

  function automatic logic kills(input entry_t entry);
    return kill_hits(i_kill, entry.stream) || (i_kill_absolute && entry.absolute);
  endfunction

  // SCHEDULER
  track_e track_r;
  entry_t tracked_r;

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_pop) begin
      assume (o_head_valid);
    end
    if (i_ins_valid && !i_pop && (u_queue.killed_r == '0)) begin
      assume (!u_queue.valid_r[DEPTH-1]);
    end
    if (i_ins_valid) begin
      assume (!no_insert_r);
    end
    if (i_ins_valid && (track_r != IDLE)) begin
      assume (cand_r != tracked_r);
    end
    assume (near(i_cand.key, cand_r.key));
    for (int i = 0; i < DEPTH; i++) begin
      if (u_queue.valid_r[i]) begin
        assume (near(i_cand.key, u_queue.entry_r[i].key));
        if (i_ins_valid) begin
          assume (cand_r != u_queue.entry_r[i]);
        end
      end
    end
  end

  // TRACKED ENTRY
  logic released;
  int   copies;
  int   live_copies;

  assign released = i_pop && (o_head == tracked_r);

  always_comb begin
    copies = 0;
    live_copies = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (u_queue.valid_r[i] && (u_queue.entry_r[i] == tracked_r)) begin
        copies++;
        if (!u_queue.killed_r[i]) begin
          live_copies++;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= IDLE;
    end else begin
      case (track_r)
        IDLE: begin
          if (i_ins_valid && i_pick) begin
            track_r   <= (i_kill.valid && i_kill.all) ? GONE : (kills(cand_r) ? KILLED : LIVE);
            tracked_r <= cand_r;
          end
        end
        LIVE: begin
          if (released || (i_kill.valid && i_kill.all)) begin
            track_r <= GONE;
          end else if (kills(tracked_r)) begin
            track_r <= KILLED;
          end
        end
        KILLED: begin
          if ((copies == 0) || (i_kill.valid && i_kill.all)) begin
            track_r <= GONE;
          end
        end
        default: ;
      endcase
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // exactly one copy while live, none once released, a killed one never released
      if (track_r == LIVE) begin
        assert ((copies == 1) && (live_copies == 1));
      end
      if (track_r == KILLED) begin
        assert ((copies <= 1) && (live_copies == 0));
        assert (!released);
      end
      if (track_r == GONE) begin
        assert (copies == 0);
      end

      // empty after a reset or a kill of every entry
      if (fresh_r) begin
        assert ((u_queue.valid_r == '0) && no_insert_r);
      end

      for (int i = 0; i < DEPTH; i++) begin
        // sorted, no holes, kill marks only on entries
        if (i < DEPTH - 1) begin
          if (!u_queue.valid_r[i]) begin
            assert (!u_queue.valid_r[i+1]);
          end
          if (u_queue.valid_r[i+1]) begin
            assert (!entry_before(
                u_queue.entry_r[i+1].key,
                u_queue.entry_r[i+1].stream,
                u_queue.entry_r[i].key,
                u_queue.entry_r[i].stream
            ));
          end
        end
        if (u_queue.killed_r[i]) begin
          assert (u_queue.valid_r[i]);
        end

        // compare bits against the candidate, entries distinct and near
        if (!fresh_r) begin
          assert (u_queue.before_r[i] ==
                  (!u_queue.valid_r[i] || entry_before(
                   cand_r.key, cand_r.stream, u_queue.entry_r[i].key, u_queue.entry_r[i].stream)));
        end
        if (u_queue.valid_r[i]) begin
          assert (near(cand_r.key, u_queue.entry_r[i].key));
          for (int j = i + 1; j < DEPTH; j++) begin
            if (u_queue.valid_r[j]) begin
              assert (u_queue.entry_r[i] != u_queue.entry_r[j]);
              assert (near(u_queue.entry_r[i].key, u_queue.entry_r[j].key));
            end
          end
        end
      end
    end
  end

endmodule
