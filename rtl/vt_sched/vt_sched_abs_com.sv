// Committed keys of the absolute-time streams: the last key released or skipped.
module vt_sched_abs_com
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TX_STREAMS-1:0] i_start,
    input  logic                  i_rel_write,
    input  logic [  TX_SID_W-1:0] i_rel_stream,
    input  tod_t                  i_rel_key,
    input  logic                  i_skip_write,
    input  logic [  TX_SID_W-1:0] i_skip_stream,
    input  tod_t                  i_skip_key,
    input  logic                  i_read_valid,
    input  logic [  TX_SID_W-1:0] i_read_stream,
    output tod_t                  o_key           // in the cycle after the read
);

  // Released and skipped keys go to RAMs of their own, so that a search
  // result never waits for the release, and a flag per stream tells which
  // one is later. A write to the row read in the same cycle is forwarded.
  logic [TX_STREAMS-1:0] skip_later_r;
  logic [TX_STREAMS-1:0] skip_later_nxt;
  logic [     TOD_W-1:0] rel_rdata;
  logic [     TOD_W-1:0] skip_rdata;
  logic                  rel_fwd_r;
  logic                  skip_fwd_r;
  tod_t                  rel_fwd_key_r;
  tod_t                  skip_fwd_key_r;
  logic                  use_skip_r;

  // KEY RAMS
  vt_ram_1r1w #(
      .WIDTH(TOD_W),
      .DEPTH(TX_STREAMS)
  ) u_rel_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n && i_rel_write),
      .i_waddr(i_rel_stream),
      .i_wdata(i_rel_key),
      .i_re   (i_read_valid),
      .i_raddr(i_read_stream),
      .o_rdata(rel_rdata)
  );

  vt_ram_1r1w #(
      .WIDTH(TOD_W),
      .DEPTH(TX_STREAMS)
  ) u_skip_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n && i_skip_write),
      .i_waddr(i_skip_stream),
      .i_wdata(i_skip_key),
      .i_re   (i_read_valid),
      .i_raddr(i_read_stream),
      .o_rdata(skip_rdata)
  );

  // LATER KEY
  always_comb begin
    skip_later_nxt = skip_later_r & ~i_start;
    if (i_skip_write) begin
      skip_later_nxt[i_skip_stream] = 1'b1;
    end
    if (i_rel_write) begin
      skip_later_nxt[i_rel_stream] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_later_r <= '0;
      rel_fwd_r    <= 1'b0;
      skip_fwd_r   <= 1'b0;
    end else begin
      skip_later_r <= skip_later_nxt;
      rel_fwd_r    <= i_rel_write && (i_rel_stream == i_read_stream);
      skip_fwd_r   <= i_skip_write && (i_skip_stream == i_read_stream);
    end
    rel_fwd_key_r  <= i_rel_key;
    skip_fwd_key_r <= i_skip_key;
    use_skip_r     <= skip_later_nxt[i_read_stream];
  end

  // READ
  always_comb begin
    if (use_skip_r) begin
      o_key = skip_fwd_r ? skip_fwd_key_r : tod_t'(skip_rdata);
    end else begin
      o_key = rel_fwd_r ? rel_fwd_key_r : tod_t'(rel_rdata);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_write && i_skip_write |-> (i_rel_stream != i_skip_stream))
  else $error("vt_sched_abs_com: a stream released and skipped in one cycle");
`endif

endmodule
