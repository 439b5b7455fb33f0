// Per-stream snapshot of an analyzer unit, taken by copy-on-write.
module vt_an_snap
  import vt_pkg::*;
  import vt_an_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int WB    = AN_WB  // write-back stage of the unit
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_request,  // SNAPSHOT as it reaches the unit
    input logic i_snapshot,  // the same, in step with stage 0
    input logic [AN_EPOCH_W-1:0] i_state_epoch,
    input logic [AN_EPOCH_W-1:0] i_count_epoch,
    input logic [RX_STREAMS-1:0] i_state_valid,
    input logic [RX_STREAMS-1:0] i_count_valid,
    input logic [WIDTH-1:0] i_ram_rdata,  // live row read for the op in stage 1
    input an_tag_t i_write_tag,  // op in the write-back stage
    input logic [AN_STREAM_W-1:0] i_next_stream,  // op one stage before it
    input an_snap_t i_write_snap,
    input logic [WIDTH-1:0] i_write_data,
    input logic i_read,  // host read in stage 0
    input logic [AN_STREAM_W-1:0] i_read_stream,
    input logic i_read_next,  // host read of stage 0 in the next cycle
    input logic [AN_STREAM_W-1:0] i_ram_stream_next,  // its stream, for the RAM alone
    output logic o_hold,
    output logic o_read_copied,
    output logic o_read_state_valid,
    output logic o_read_count_valid,
    output logic [WIDTH-1:0] o_read_data
);

  // CONSTANTS
  localparam int HOLD_W = $clog2(WB);

  // STATE
  logic [RX_STREAMS-1:0] copied_r;
  logic [RX_STREAMS-1:0] copied_nxt;
  logic [RX_STREAMS-1:0] state_valid_r;
  logic [RX_STREAMS-1:0] state_valid_nxt;
  logic [RX_STREAMS-1:0] count_valid_r;
  logic [RX_STREAMS-1:0] count_valid_nxt;
  logic [HOLD_W-1:0] hold_r;
  logic flag_rst_n_r;
  logic copied_early_r;
  logic copied_same_r;
  logic copied;
  logic [WIDTH-1:0] live_r[2:WB];
  an_snap_t snap_now;
  logic save_result;
  logic save_live;
  logic snap_we;
  logic [WIDTH-1:0] snap_wdata;

  // LIVE ROW OF EACH OP
  // The row an op read from the live RAM travels with it to write-back, where
  // the first update of a stream after a snapshot saves it.
  always_ff @(posedge i_clk) begin
    live_r[2] <= i_ram_rdata;
    for (int k = 3; k <= WB; k++) begin
      live_r[k] <= live_r[k-1];
    end
  end

  // SAVE AT WRITE-BACK
  // An op accepted before the snapshot belongs to it, so its result becomes
  // the stream's saved row, unless a clear that came before the snapshot
  // had already removed it. The first op accepted after the snapshot saves
  // the live row it started from. Older ops of its stream in flight were
  // dropped by a clear, or they have set the copied flag before it.
  always_comb begin
    snap_now = snap_mark(
      i_write_snap,
      i_snapshot,
      i_write_tag.state_epoch,
      i_write_tag.count_epoch,
      i_state_epoch,
      i_count_epoch
    );
    save_result = i_write_tag.track && snap_now.pre && snap_now.state_ok;
    save_live = i_write_tag.track && !snap_now.pre && !copied;
    snap_we = save_result || save_live;
    snap_wdata = save_result ? i_write_data : live_r[WB];

    copied_nxt = copied_r;
    state_valid_nxt = state_valid_r;
    count_valid_nxt = count_valid_r;
    if (i_snapshot) begin
      copied_nxt = '0;
      state_valid_nxt = i_state_valid;
      count_valid_nxt = i_count_valid;
    end
    if (snap_we) begin
      copied_nxt[i_write_tag.stream] = 1'b1;
    end
    if (save_result) begin
      state_valid_nxt[i_write_tag.stream] = 1'b1;
      count_valid_nxt[i_write_tag.stream] = snap_now.count_ok;
    end
  end

  vt_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (RX_STREAMS),
      .EARLY_ADDR(1'b1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n && snap_we),
      .i_waddr(i_next_stream),
      .i_wdata(snap_wdata),
      .i_re   (i_rst_n && i_read_next),
      .i_raddr(i_ram_stream_next),
      .o_rdata(o_read_data)
  );

  // COPIED FLAG OF THE WRITE-BACK OP
  // The flag is looked up a stage early and corrected for the cycle between,
  // which keeps the wide lookup off the RAM write enable.
  always_ff @(posedge i_clk) begin
    copied_early_r <= copied_r[i_next_stream] && !i_snapshot;
    copied_same_r  <= snap_we && (i_write_tag.stream == i_next_stream);
  end

  assign copied = copied_early_r || copied_same_r;

  // READ HOLD
  // Ops accepted before a snapshot stay in flight for WB cycles after it, so
  // host reads wait that long. A read issued after the hold reaches stage 0
  // after the last of them has been saved.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else if (i_request) begin
      hold_r <= HOLD_W'(WB - 1);
    end else if (hold_r != '0) begin
      hold_r <= hold_r - 1'b1;
    end
  end

  assign o_hold = i_request || (hold_r != '0);

  // REGISTERS
  // Before the first snapshot every stream reads as after a state clear. The
  // flags take the reset a cycle late, as in the state RAM.
  always_ff @(posedge i_clk) begin
    flag_rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!flag_rst_n_r) begin
      copied_r <= '0;
      state_valid_r <= '0;
      count_valid_r <= '1;
    end else begin
      copied_r <= copied_nxt;
      state_valid_r <= state_valid_nxt;
      count_valid_r <= count_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_read_copied <= copied_r[i_read_stream];
    o_read_state_valid <= state_valid_r[i_read_stream];
    o_read_count_valid <= count_valid_r[i_read_stream];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snapshot |=> ($countones(
      copied_r
  ) <= 1))
  else $error("%m: copied flags left set by a snapshot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_tag.track |-> (copied == copied_r[i_write_tag.stream]))
  else $error("%m: copied flag of the write-back op looked up wrong");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) save_result |-> i_write_tag.track)
  else $error("%m: snapshot row saved without an update");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> !(i_write_tag.track && i_write_snap.pre))
  else $error("%m: host read while an op of the last snapshot is still being saved");
`endif

endmodule
