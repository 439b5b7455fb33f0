// Stage registers, state RAM and snapshot of an analyzer read-modify-write pipeline.
module vt_an_pipe
  import vt_pkg::*;
  import vt_an_pkg::*;
#(
    parameter type ENTRY_T = logic,  // record or host read ahead of stage 0
    parameter type OP_T = logic,
    parameter type STATE_T = logic,  // per-stream row of the state RAM
    parameter int WB = AN_WB,  // write-back stage
    parameter int CLEAR_DELAY = 1,  // cycles from the unit inputs to stage 0
    parameter int GROUP_STAGE = 2,  // stage that updates field group 0
    parameter int GROUPS = 1,
    parameter STATE_T [GROUPS-1:0] GROUP_FIELDS = '0,
    parameter STATE_T COUNT_KEEP = '0,  // fields that a counter clear keeps
    parameter STATE_T COUNT_START = '0  // values of the others after it
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_state_clear,
    input  logic                     i_count_clear,
    input  logic                     i_snapshot,
    // entry
    input  ENTRY_T                   i_entry,
    input  logic   [AN_STREAM_W-1:0] i_snap_stream,  // snapshot RAM row of a read in i_entry
    output ENTRY_T                   o_entry,
    // stages 0 and 1
    input  OP_T                      i_entry_op,     // the unit's own fields of the op in stage 0
    input  STATE_T                   i_start_row,    // row after a state clear, for stage 1
    output STATE_T                   o_base_work,
    input  OP_T                      i_base_op,      // stage 1 as the unit completes it
    input  STATE_T                   i_base_work,
    // stages 2 to WB - 1
    input  OP_T    [         WB-1:2] i_update_op,
    input  STATE_T [         WB-1:2] i_update_work,
    // stage registers
    output OP_T    [           WB:1] o_op,
    output STATE_T [           WB:1] o_work,
    output logic                     o_hold,         // host reads wait for a snapshot
    output logic                     o_write
);

  // CONSTANTS
  localparam int STATE_W = $bits(STATE_T);

  // STATE
  logic [RX_STREAMS-1:0] state_valid;
  logic [RX_STREAMS-1:0] count_valid;
  logic [AN_EPOCH_W-1:0] state_epoch;
  logic [AN_EPOCH_W-1:0] count_epoch;
  logic [CLEAR_DELAY-1:0] state_clear_r;
  logic [CLEAR_DELAY-1:0] count_clear_r;
  logic [CLEAR_DELAY-1:0] snapshot_r;

  ENTRY_T entry_r;
  OP_T op_r[1:WB];
  OP_T op_nxt[0:WB-1];
  STATE_T work_r[1:WB];
  STATE_T work_nxt[0:WB-1];
  an_tag_t [WB:1] stage_tag;

  logic clear_state;
  logic clear_count;
  logic snapshot;
  logic [STATE_W-1:0] ram_rdata;
  logic [STATE_W-1:0] snap_rdata;
  logic read_copied;
  logic read_state_valid;
  logic read_count_valid;

  always_comb begin
    for (int k = 1; k <= WB; k++) begin
      stage_tag[k] = '{op_r[k].track, op_r[k].index, op_r[k].state_epoch, op_r[k].count_epoch};
    end
  end

  // Clears and records meet the state pipeline CLEAR_DELAY cycles after
  // the unit takes them, so the clears and the snapshot are delayed to keep
  // their order with records.
  assign clear_state = state_clear_r[CLEAR_DELAY-1];
  assign clear_count = count_clear_r[CLEAR_DELAY-1];
  assign snapshot = snapshot_r[CLEAR_DELAY-1];

  // STAGES 0 AND 1
  OP_T match_op;
  STATE_T match_work;

  vt_an_head #(
      .OP_T        (OP_T),
      .STATE_T     (STATE_T),
      .WB          (WB),
      .GROUP_STAGE (GROUP_STAGE),
      .GROUPS      (GROUPS),
      .GROUP_FIELDS(GROUP_FIELDS),
      .COUNT_KEEP  (COUNT_KEEP),
      .COUNT_START (COUNT_START)
  ) u_head (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_track           (entry_r.track),
      .i_index           (entry_r.index),
      .i_entry_op        (i_entry_op),
      .i_snapshot        (snapshot),
      .i_state_clear     (clear_state),
      .i_count_clear     (clear_count),
      .i_state_epoch     (state_epoch),
      .i_count_epoch     (count_epoch),
      .i_state_valid     (state_valid),
      .i_count_valid     (count_valid),
      .i_stage_tag       (stage_tag),
      .o_match_op        (match_op),
      .o_match_work      (match_work),
      .i_base_op         (op_r[1]),
      .i_work            (o_work),
      .i_start_row       (i_start_row),
      .i_ram_rdata       (STATE_T'(ram_rdata)),
      .i_snap_rdata      (STATE_T'(snap_rdata)),
      .i_read_copied     (read_copied),
      .i_read_state_valid(read_state_valid),
      .i_read_count_valid(read_count_valid),
      .o_base_work       (o_base_work)
  );

  // STAGE INPUTS AND OUTPUTS
  always_comb begin
    for (int k = 1; k <= WB; k++) begin
      o_op[k]   = op_r[k];
      o_work[k] = work_r[k];
    end

    op_nxt[0]   = match_op;
    work_nxt[0] = match_work;
    op_nxt[1]   = i_base_op;
    work_nxt[1] = i_base_work;
    for (int k = 2; k < WB; k++) begin
      op_nxt[k]   = i_update_op[k];
      work_nxt[k] = i_update_work[k];
    end
  end

  // STAGE WB: WRITE BACK
  vt_an_state #(
      .WIDTH(STATE_W)
  ) u_state (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state_clear     (clear_state),
      .i_count_clear     (clear_count),
      .o_state_epoch     (state_epoch),
      .o_count_epoch     (count_epoch),
      .o_state_valid     (state_valid),
      .o_count_valid     (count_valid),
      .i_read_next       (i_entry.track || i_entry.read),
      .i_read_stream_next(i_entry.index),
      .o_read_data       (ram_rdata),
      .i_next_tag        (stage_tag[WB-1]),
      .i_write_tag       (stage_tag[WB]),
      .i_write_data      (work_r[WB]),
      .o_write           (o_write)
  );

  // SNAPSHOT
  vt_an_snap #(
      .WIDTH(STATE_W),
      .WB   (WB)
  ) u_snap (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_request         (i_snapshot),
      .i_snapshot        (snapshot),
      .i_state_epoch     (state_epoch),
      .i_count_epoch     (count_epoch),
      .i_state_valid     (state_valid),
      .i_count_valid     (count_valid),
      .i_ram_rdata       (ram_rdata),
      .i_write_tag       (stage_tag[WB]),
      .i_next_stream     (stage_tag[WB-1].stream),
      .i_write_snap      (op_r[WB].snap),
      .i_write_data      (work_r[WB]),
      .i_read            (entry_r.read),
      .i_read_stream     (entry_r.index),
      .i_read_next       (i_entry.read),
      .i_ram_stream_next (i_snap_stream),
      .o_hold            (o_hold),
      .o_read_copied     (read_copied),
      .o_read_state_valid(read_state_valid),
      .o_read_count_valid(read_count_valid),
      .o_read_data       (snap_rdata)
  );

  // REGISTERS
  // Ops past stage 0 in the cycle of a snapshot were accepted before it.
  always_ff @(posedge i_clk) begin
    entry_r <= i_entry;
    for (int j = 1; j <= WB; j++) begin
      op_r[j]   <= op_nxt[j-1];
      work_r[j] <= work_nxt[j-1];
    end
    for (int j = 2; j <= WB; j++) begin
      op_r[j].next_keep  <= op_nxt[j-1].fwd[1] && op_nxt[j-1].fwd_count;
      op_r[j].next_clear <= op_nxt[j-1].fwd[1] && !op_nxt[j-1].fwd_count;
    end
    for (int j = 2; j <= WB; j++) begin
      op_r[j].snap <= snap_mark(
          op_nxt[j-1].snap,
          snapshot,
          op_nxt[j-1].state_epoch,
          op_nxt[j-1].count_epoch,
          state_epoch,
          count_epoch
      );
    end

    if (!i_rst_n) begin
      state_clear_r <= '0;
      count_clear_r <= '0;
      snapshot_r <= '0;
      entry_r.track <= 1'b0;
      entry_r.read <= 1'b0;
      for (int j = 1; j <= WB; j++) begin
        op_r[j].track <= 1'b0;
        op_r[j].read  <= 1'b0;
      end
    end else begin
      state_clear_r <= CLEAR_DELAY'({state_clear_r, i_state_clear});
      count_clear_r <= CLEAR_DELAY'({count_clear_r, i_count_clear});
      snapshot_r <= CLEAR_DELAY'({snapshot_r, i_snapshot});
    end
  end

  // OUTPUTS
  assign o_entry = entry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  generate
    for (genvar j = 1; j <= WB; j++) begin : g_stage_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (op_r[j].track || op_r[j].read) |-> $onehot0(
          op_r[j].fwd
      ))
      else $error("%m: forward select of stage %0d not one-hot", j);
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(op_r[j].track && op_r[j].read))
      else $error("%m: record and read share stage %0d", j);
    end
    for (genvar j = 2; j < WB; j++) begin : g_update_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          op_r[j].track |-> !(op_r[j].next_keep && op_r[j].next_clear))
      else $error("%m: stage %0d keeps and clears the update ahead", j);
    end
  endgenerate
`endif

endmodule
