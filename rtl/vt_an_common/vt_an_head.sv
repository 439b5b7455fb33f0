// Stages 0 and 1 of an analyzer pipeline: forwarding match and base state.
module vt_an_head
  import vt_pkg::*;
  import vt_an_pkg::*;
#(
    parameter type OP_T = logic,
    parameter type STATE_T = logic,
    parameter int WB = AN_WB,  // write-back stage of the unit
    parameter int GROUP_STAGE = 2,  // stage that updates field group 0
    parameter int GROUPS = 1,
    parameter STATE_T [GROUPS-1:0] GROUP_FIELDS = '0,
    parameter STATE_T COUNT_KEEP = '0,  // fields that a counter clear keeps
    parameter STATE_T COUNT_START = '0  // values of the others after it
) (
    input logic i_clk,
    input logic i_rst_n,
    // stage 0
    input logic i_track,
    input logic [AN_STREAM_W-1:0] i_index,
    input OP_T i_entry_op,  // the unit's own fields of the op
    input logic i_snapshot,
    input logic i_state_clear,
    input logic i_count_clear,
    input logic [AN_EPOCH_W-1:0] i_state_epoch,
    input logic [AN_EPOCH_W-1:0] i_count_epoch,
    input logic [RX_STREAMS-1:0] i_state_valid,
    input logic [RX_STREAMS-1:0] i_count_valid,
    input an_tag_t [WB:1] i_stage_tag,
    output OP_T o_match_op,
    output STATE_T o_match_work,
    // stage 1
    // verilator lint_off UNUSEDSIGNAL
    input OP_T i_base_op,  // only the fields of the pipeline are read
    // verilator lint_on UNUSEDSIGNAL
    input STATE_T [WB:1] i_work,
    input STATE_T i_start_row,  // row of a stream after a state clear
    input STATE_T i_ram_rdata,
    input STATE_T i_snap_rdata,
    input logic i_read_copied,
    input logic i_read_state_valid,
    input logic i_read_count_valid,
    output STATE_T o_base_work
);

  function automatic STATE_T count_mask(input STATE_T state, input logic keep);
    return keep ? state : ((state & COUNT_KEEP) | COUNT_START);
  endfunction

  function automatic STATE_T merge(input STATE_T base, input STATE_T source, input STATE_T mask);
    return (base & ~mask) | (source & mask);
  endfunction

  // STAGE 0: MATCH AND RAM READ
  // A record in the cycle of a snapshot written with a clear is taken after
  // the clear too, so that the snapshot and the clear cut at one point and
  // the record is counted once.
  logic [WB:1] fwd;
  logic fwd_count;
  logic cut_state;
  logic cut_count;
  logic [AN_EPOCH_W-1:0] entry_state_epoch;
  logic [AN_EPOCH_W-1:0] entry_count_epoch;

  assign cut_state = i_snapshot && i_state_clear;
  assign cut_count = i_snapshot && i_count_clear;
  assign entry_state_epoch = i_state_epoch + AN_EPOCH_W'(cut_state);
  assign entry_count_epoch = i_count_epoch + AN_EPOCH_W'(cut_count);

  // Reads take the snapshot, never an update in flight.
  vt_an_forward #(
      .WB(WB)
  ) u_forward (
      .i_enable     (i_track),
      .i_stream     (i_index),
      .i_state_epoch(entry_state_epoch),
      .i_count_epoch(entry_count_epoch),
      .i_stage      (i_stage_tag),
      .o_fwd        (fwd),
      .o_fwd_count  (fwd_count)
  );

  // A host read takes the valid flags of the snapshot in stage 1, so only
  // the record's stream is looked up here.
  always_comb begin
    OP_T op;

    op = i_entry_op;
    op.state_epoch = entry_state_epoch;
    op.count_epoch = entry_count_epoch;
    op.state_valid = i_state_valid[i_index] && !cut_state;
    op.count_valid = (i_count_valid[i_index] || cut_state) && !cut_count;
    op.fwd = fwd;
    op.fwd_count = fwd_count;
    op.captured = fwd[WB];
    o_match_op = op;

    // The update leaving WB this cycle is not in the RAM read data.
    o_match_work = count_mask(i_work[WB], fwd_count);
  end

  // STAGE 1: BASE STATE
  // A host read takes the stream's saved row once it is copied, and the live
  // row before that, with the valid flags of the snapshot. An older update
  // of the stream in flight gives every field group that it has finished.
  always_comb begin
    STATE_T work;
    STATE_T row;
    logic   state_valid_base;
    logic   count_valid_base;

    row = (i_base_op.read && i_read_copied) ? i_snap_rdata : i_ram_rdata;
    state_valid_base = i_base_op.read ? i_read_state_valid : i_base_op.state_valid;
    count_valid_base = i_base_op.read ? i_read_count_valid : i_base_op.count_valid;

    if (i_base_op.captured) begin
      work = i_work[1];
    end else if (!state_valid_base) begin
      work = count_mask(i_start_row, count_valid_base);
    end else begin
      work = count_mask(row, count_valid_base);
    end

    for (int group = 0; group < GROUPS; group++) begin
      for (int older = GROUP_STAGE + group + 1; older <= WB; older++) begin
        if (i_base_op.fwd[older-1]) begin
          work = merge(work, count_mask(i_work[older], i_base_op.fwd_count), GROUP_FIELDS[group]);
        end
      end
    end

    o_base_work = work;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fwd))
  else $error("%m: more than one update to forward from");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_base_op.captured |-> i_base_op.track)
  else $error("%m: captured update for an op that is not a record");
`endif

endmodule
