// Per-stream state RAM of an analyzer unit, with its clear epochs and valid flags.
module vt_an_state
  import vt_pkg::*;
  import vt_an_pkg::*;
#(
    parameter int WIDTH = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_state_clear,
    input  logic                      i_count_clear,
    output logic    [ AN_EPOCH_W-1:0] o_state_epoch,
    output logic    [ AN_EPOCH_W-1:0] o_count_epoch,
    output logic    [ RX_STREAMS-1:0] o_state_valid,
    output logic    [ RX_STREAMS-1:0] o_count_valid,
    input  logic                      i_read_next,         // read of stage 0 in the next cycle
    input  logic    [AN_STREAM_W-1:0] i_read_stream_next,
    output logic    [      WIDTH-1:0] o_read_data,
    // verilator lint_off UNUSEDSIGNAL
    // Only its stream is used, as the write address a cycle ahead.
    input  an_tag_t                   i_next_tag,          // op one stage before write-back
    // verilator lint_on UNUSEDSIGNAL
    input  an_tag_t                   i_write_tag,
    input  logic    [      WIDTH-1:0] i_write_data,
    output logic                      o_write
);

  // STATE
  // Every clear advances an epoch, and an op carries the epochs of the cycle
  // it was accepted in. A record accepted in the cycle of a clear counts as
  // before it. Updates from before a clear are not forwarded to later records
  // and are not written back, so no stale row comes back to life.
  logic [RX_STREAMS-1:0] state_valid_r;
  logic [RX_STREAMS-1:0] state_valid_nxt;
  logic [RX_STREAMS-1:0] count_valid_r;
  logic [RX_STREAMS-1:0] count_valid_nxt;
  logic [AN_EPOCH_W-1:0] state_epoch_r;
  logic [AN_EPOCH_W-1:0] state_epoch_nxt;
  logic [AN_EPOCH_W-1:0] count_epoch_r;
  logic [AN_EPOCH_W-1:0] count_epoch_nxt;
  logic ram_re_next;
  logic ram_we;
  logic write;
  logic flag_rst_n_r;

  // WRITE BACK AND VALID FLAGS
  // An update accepted before a clear is dropped here, so that it never
  // brings back state that the clear removed. Only the RAM write is gated by
  // the reset, because the flags are reset anyway and the reset input has a
  // large fan-out.
  always_comb begin
    logic state_current;
    logic count_current;

    state_current = (i_write_tag.state_epoch == state_epoch_r) && !i_state_clear;
    count_current = (i_write_tag.count_epoch == count_epoch_r) && !i_count_clear;
    ram_re_next = i_rst_n && i_read_next;
    write = i_write_tag.track && state_current;
    ram_we = i_rst_n && write;

    state_valid_nxt = state_valid_r;
    count_valid_nxt = count_valid_r;
    if (write) begin
      state_valid_nxt[i_write_tag.stream] = 1'b1;
      if (count_current) begin
        count_valid_nxt[i_write_tag.stream] = 1'b1;
      end
    end
    // A state clear leaves every stream at its initial state, counters
    // included. A counter clear in the same cycle acts after it.
    if (i_state_clear) begin
      state_valid_nxt = '0;
      count_valid_nxt = '1;
    end
    if (i_count_clear) begin
      count_valid_nxt = '0;
    end

    state_epoch_nxt = state_epoch_r + AN_EPOCH_W'(i_state_clear);
    count_epoch_nxt = count_epoch_r + AN_EPOCH_W'(i_count_clear);
  end

  vt_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (RX_STREAMS),
      .EARLY_ADDR(1'b1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (ram_we),
      .i_waddr(i_next_tag.stream),
      .i_wdata(i_write_data),
      .i_re   (ram_re_next),
      .i_raddr(i_read_stream_next),
      .o_rdata(o_read_data)
  );

  // REGISTERS
  // The flag arrays take the reset through a register of their own, a cycle
  // late, so that the reset input does not drive two thousand flags in the
  // cycle it arrives. No record or read reaches them in that cycle.
  always_ff @(posedge i_clk) begin
    flag_rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!flag_rst_n_r) begin
      state_valid_r <= '0;
      count_valid_r <= '1;
    end else begin
      state_valid_r <= state_valid_nxt;
      count_valid_r <= count_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_epoch_r <= '0;
      count_epoch_r <= '0;
    end else begin
      state_epoch_r <= state_epoch_nxt;
      count_epoch_r <= count_epoch_nxt;
    end
  end

  // OUTPUTS
  assign o_state_epoch = state_epoch_r;
  assign o_count_epoch = count_epoch_r;
  assign o_state_valid = state_valid_r;
  assign o_count_valid = count_valid_r;
  assign o_write = ram_we;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state_clear |=> (state_valid_r == '0))
  else $error("%m: stream left valid after a state clear");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count_clear |=> (count_valid_r == '0))
  else $error("%m: counters left valid after a counter clear");
`endif

endmodule
