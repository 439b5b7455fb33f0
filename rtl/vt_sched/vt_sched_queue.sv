// Sorted launch queue in flops with an insert and two removals per cycle.
module vt_sched_queue
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  entry_t                i_cand,
    input  logic                  i_ins_valid,
    input  entry_t                i_ins,
    input  logic                  i_ins_bank,
    input  logic                  i_pop,
    input  kill_t                 i_kill,
    input  logic                  i_kill_absolute,
    output logic                  o_head_valid,
    output entry_t                o_head,
    output logic                  o_head_bank,
    output logic                  o_next_valid,
    output logic   [TX_SID_W-1:0] o_next_stream     // head after a release in this cycle
);

  localparam int DEPTH = QUEUE_DEPTH;
  localparam int LEVELS = QUEUE_IDX_W;

  // ENTRIES
  logic   [DEPTH-1:0] valid_r;
  logic   [DEPTH-1:0] valid_nxt;
  logic   [DEPTH-1:0] killed_r;
  logic   [DEPTH-1:0] killed_nxt;
  logic   [DEPTH-1:0] before_r;  // the entry inserted next cycle goes before this one
  logic   [DEPTH-1:0] before_nxt;
  logic   [DEPTH-1:0] bank_r;
  logic   [DEPTH-1:0] bank_nxt;
  entry_t             entry_r                                                         [DEPTH];
  entry_t             entry_nxt                                                       [DEPTH];

  // CANDIDATE COMPARE
  // The candidate of this cycle is inserted in the next one. Its compare
  // against every entry is taken now and its result bit travels with the entry
  // through this cycle's shift, so the insert needs no compare.
  logic   [DEPTH-1:0] cand_before;
  logic               cand_before_ins;
  logic   [DEPTH-1:0] killed_mark;
  logic               ins_killed;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      cand_before[i] = !valid_r[i] ||
          entry_before(i_cand.key, i_cand.stream, entry_r[i].key, entry_r[i].stream);
      killed_mark[i] = killed_r[i] || (valid_r[i] && kill_hits(i_kill, entry_r[i].stream)) ||
          (i_kill_absolute && valid_r[i] && entry_r[i].absolute);
    end
    cand_before_ins = entry_before(i_cand.key, i_cand.stream, i_ins.key, i_ins.stream);

    // An insert that meets a kill of its stream is still placed, marked
    // killed, and leaves by the compaction. This keeps the kill, which comes
    // late from the command decision, off the select of every position.
    ins_killed = kill_hits(i_kill, i_ins.stream) || (i_kill_absolute && i_ins.absolute);
  end

  // REMOVAL MASK
  // Killed entries leave one per cycle, lowest position first, beside the
  // release at the head. The mask marks every position at or after the first
  // killed one, built as a log-depth prefix OR.
  logic [DEPTH-1:0] prefix[LEVELS+1];

  always_comb begin
    prefix[0] = killed_r;
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (i >= (1 << level)) begin
          prefix[level+1][i] = prefix[level][i] | prefix[level][i-(1<<level)];
        end else begin
          prefix[level+1][i] = prefix[level][i];
        end
      end
    end
  end

  // COMPACT, RELEASE, THEN INSERT
  // The release shift comes last because the release decision is the latest
  // signal into the queue.
  queue_slot_t current   [DEPTH];
  queue_slot_t unkilled  [DEPTH];
  queue_slot_t popped    [DEPTH];
  queue_slot_t empty;
  logic        ins_here;
  logic        ins_above;

  always_comb begin
    empty            = '0;
    empty.ins_first  = 1'b1;
    empty.cand_first = 1'b1;
    empty.entry      = entry_r[DEPTH-1];

    for (int i = 0; i < DEPTH; i++) begin
      current[i].valid = valid_r[i];
      current[i].killed = killed_mark[i];
      current[i].ins_first = before_r[i];
      current[i].cand_first = cand_before[i];
      current[i].bank = bank_r[i];
      current[i].entry = entry_r[i];
    end

    for (int i = 0; i < DEPTH; i++) begin
      if (!prefix[LEVELS][i]) begin
        unkilled[i] = current[i];
      end else if (i == DEPTH - 1) begin
        unkilled[i] = empty;
      end else begin
        unkilled[i] = current[(i+1)%DEPTH];
      end
    end

    for (int i = 0; i < DEPTH; i++) begin
      if (!i_pop) begin
        popped[i] = unkilled[i];
      end else if (i == DEPTH - 1) begin
        popped[i] = empty;
      end else begin
        popped[i] = unkilled[(i+1)%DEPTH];
      end
    end

    for (int i = 0; i < DEPTH; i++) begin
      ins_above = (i > 0) && popped[(i+DEPTH-1)%DEPTH].ins_first;
      ins_here  = i_ins_valid && popped[i].ins_first && !ins_above;
      if (ins_here) begin
        valid_nxt[i]  = 1'b1;
        killed_nxt[i] = ins_killed;
        before_nxt[i] = cand_before_ins;
        bank_nxt[i]   = i_ins_bank;
        entry_nxt[i]  = i_ins;
      end else if (i_ins_valid && ins_above) begin
        valid_nxt[i]  = popped[(i+DEPTH-1)%DEPTH].valid;
        killed_nxt[i] = popped[(i+DEPTH-1)%DEPTH].killed;
        before_nxt[i] = popped[(i+DEPTH-1)%DEPTH].cand_first;
        bank_nxt[i]   = popped[(i+DEPTH-1)%DEPTH].bank;
        entry_nxt[i]  = popped[(i+DEPTH-1)%DEPTH].entry;
      end else begin
        valid_nxt[i]  = popped[i].valid;
        killed_nxt[i] = popped[i].killed;
        before_nxt[i] = popped[i].cand_first;
        bank_nxt[i]   = popped[i].bank;
        entry_nxt[i]  = popped[i].entry;
      end
    end

    if (i_kill.valid && i_kill.all) begin
      valid_nxt  = '0;
      killed_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      killed_r <= '0;
    end else begin
      valid_r  <= valid_nxt;
      killed_r <= killed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    before_r <= before_nxt;
    bank_r   <= bank_nxt;
    entry_r  <= entry_nxt;
  end

  assign o_head_valid  = valid_r[0] && !killed_r[0];
  assign o_head        = entry_r[0];
  assign o_head_bank   = bank_r[0];

  // NEXT HEAD
  // This cycle's insert becomes the head after a release if it goes before
  // the second entry, and the second entry does otherwise. A removal of
  // killed entries at the top is not foreseen.
  assign o_next_valid  = (i_ins_valid && before_r[1]) || valid_r[1];
  assign o_next_stream = (i_ins_valid && before_r[1]) ? i_ins.stream : entry_r[1].stream;

  // ASSERTIONS
`ifndef SYNTHESIS
  entry_t cand_r;

  always_ff @(posedge i_clk) begin
    cand_r <= i_cand;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> (i_ins == cand_r))
  else $error("vt_sched_queue: insert differs from the compared candidate");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ins_valid && !i_pop && (killed_r == '0) |-> !valid_r[DEPTH-1])
  else $error("vt_sched_queue: insert into a full queue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("vt_sched_queue: pop without a live head");

  // Every entry leaves once: by a release at the head or, once killed, by
  // the compaction. Nothing is inserted while the compare bits are stale.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_kill.valid && i_kill.all) |=>
      ($countones(
      valid_r
  ) == $past(
      $countones(valid_r) + int'(i_ins_valid) - int'(i_pop) - int'(killed_r != '0)
  )))
  else $error("vt_sched_queue: entry lost or duplicated");
  assert property (@(posedge i_clk) i_pop |-> !killed_r[0])
  else $error("vt_sched_queue: killed entry released");
  assert property (@(posedge i_clk) (!i_rst_n || (i_kill.valid && i_kill.all)) |=> !i_ins_valid)
  else $error("vt_sched_queue: insert right after a reset or a full kill");

  for (genvar i = 0; i < DEPTH - 1; i++) begin : g_sorted
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r[i] |-> !valid_r[i+1])
    else $error("vt_sched_queue: hole at %0d", i);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[i+1] |-> !entry_before(
        entry_r[i+1].key, entry_r[i+1].stream, entry_r[i].key, entry_r[i].stream
    ))
    else $error("vt_sched_queue: out of order at %0d", i);
  end
`endif

endmodule
