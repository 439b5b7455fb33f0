// Stages 0 and 1 of the latency pipeline: forwarding match and base state.
module vt_lat_head
  import vt_pkg::*;
  import vt_an_pkg::*;
  import vt_lat_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // stage 0
    input  lat_op_t                     i_entry,
    input  logic                        i_snapshot,
    input  logic                        i_state_clear,
    input  logic                        i_count_clear,
    input  logic       [   EPOCH_W-1:0] i_state_epoch,
    input  logic       [   EPOCH_W-1:0] i_count_epoch,
    input  logic       [RX_STREAMS-1:0] i_state_valid,
    input  logic       [RX_STREAMS-1:0] i_count_valid,
    input  an_edges_t                   i_edges,
    input  an_tag_t    [          WB:1] i_stage_tag,
    output lat_op_t                     o_match_op,
    output lat_state_t                  o_match_work,
    // stage 1
    input  lat_op_t                     i_base_op,
    input  lat_state_t [          WB:1] i_work,
    input  logic       [   STATE_W-1:0] i_ram_rdata,
    input  logic       [   STATE_W-1:0] i_snap_rdata,
    input  logic                        i_read_copied,
    input  logic                        i_read_state_valid,
    input  logic                        i_read_count_valid,
    output lat_op_t                     o_base_op,
    output lat_state_t                  o_base_work
);

  // STAGE 0: MATCH AND RAM READ
  // A record in the cycle of a snapshot written with a clear is taken after
  // the clear too, so that the snapshot and the clear cut at one point and
  // the record is counted once.
  logic [WB:1] fwd;
  logic fwd_count;
  logic cut_state;
  logic cut_count;
  logic [EPOCH_W-1:0] entry_state_epoch;
  logic [EPOCH_W-1:0] entry_count_epoch;

  assign cut_state = i_snapshot && i_state_clear;
  assign cut_count = i_snapshot && i_count_clear;
  assign entry_state_epoch = i_state_epoch + EPOCH_W'(cut_state);
  assign entry_count_epoch = i_count_epoch + EPOCH_W'(cut_count);

  // Reads take the snapshot, never an update in flight.
  vt_an_forward #(
      .WB(WB)
  ) u_forward (
      .i_enable     (i_entry.track),
      .i_stream     (i_entry.index),
      .i_state_epoch(entry_state_epoch),
      .i_count_epoch(entry_count_epoch),
      .i_stage      (i_stage_tag),
      .o_fwd        (fwd),
      .o_fwd_count  (fwd_count)
  );

  always_comb begin
    lat_op_t op;

    op = i_entry;
    op.state_epoch = entry_state_epoch;
    op.count_epoch = entry_count_epoch;
    op.state_valid = i_state_valid[op.index] && !cut_state;
    op.count_valid = (i_count_valid[op.index] || cut_state) && !cut_count;
    op.fwd = fwd;
    op.fwd_count = fwd_count;
    op.captured = fwd[WB];
    for (int i = 0; i < AN_EDGES; i++) begin
      op.edge_below[i] = (i_edges[i] <= op.lat[LAT_W-1:RX_FRAC_W]);
    end
    o_match_op   = op;

    // The update leaving WB this cycle is not in the RAM read data.
    o_match_work = count_mask(i_work[WB], op.fwd_count);
  end

  // STAGE 1: BASE STATE
  // A host read takes the stream's saved row once it is copied, and the live
  // row before that, with the valid flags of the snapshot. An older update
  // of the stream in flight gives every field group that it has finished.
  always_comb begin
    lat_op_t op;
    lat_state_t work;
    lat_state_t row;
    logic state_valid_base;
    logic count_valid_base;

    op = i_base_op;
    row = lat_state_t'((op.read && i_read_copied) ? i_snap_rdata : i_ram_rdata);
    state_valid_base = op.read ? i_read_state_valid : op.state_valid;
    count_valid_base = op.read ? i_read_count_valid : op.count_valid;

    if (op.captured) begin
      work = i_work[1];
    end else if (!state_valid_base) begin
      work = count_mask('0, 1'b0);
    end else begin
      work = count_mask(row, count_valid_base);
    end

    for (int group = 0; group < GROUPS; group++) begin
      for (int older = ST_FIRST + group + 1; older <= WB; older++) begin
        if (op.fwd[older-1]) begin
          work = merge(work, count_mask(i_work[older], op.fwd_count), group_mask(group));
        end
      end
    end

    op.bin = count_edges(op.edge_below);
    o_base_op = op;
    o_base_work = work;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fwd))
  else $error("vt_lat_head: more than one update to forward from");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_base_op.captured |-> i_base_op.track)
  else $error("vt_lat_head: captured update for an op that is not a record");
`endif

endmodule
