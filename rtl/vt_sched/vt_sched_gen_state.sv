// Generation state of every stream, kept in two RAMs with a live-row flag.
module vt_sched_gen_state
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_pick_valid,
    input  logic     [TX_SID_W-1:0] i_pick_stream,
    input  logic     [TX_SID_W-1:0] i_read_stream,
    output gen_row_t                o_read_row,
    input  logic                    i_gen_write,
    input  logic     [TX_SID_W-1:0] i_gen_stream,
    input  gen_row_t                i_gen_row,
    input  logic                    i_regen_write,
    input  logic     [TX_SID_W-1:0] i_regen_stream,
    input  gen_row_t                i_regen_row
);

  // The generator and the refresh can write in one cycle, so each has its own
  // RAM and a flag per stream marks the one that holds the live row. A stream
  // can be picked again in the cycle its row is written back, and that row is
  // forwarded because the RAM returns the old one then.
  logic     [$bits(gen_row_t)-1:0] gen_rdata;
  logic     [$bits(gen_row_t)-1:0] regen_rdata;
  logic     [      TX_STREAMS-1:0] gen_src_r;  // the live row is in the refresh RAM
  logic     [      TX_STREAMS-1:0] gen_src_nxt;
  logic                            gen_fwd_r;
  gen_row_t                        gen_fwd_row_r;

  // RAMS
  vt_ram_1r1w #(
      .WIDTH($bits(gen_row_t)),
      .DEPTH(TX_STREAMS)
  ) u_gen_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n && i_gen_write),
      .i_waddr(i_gen_stream),
      .i_wdata(i_gen_row),
      .i_re   (i_pick_valid),
      .i_raddr(i_pick_stream),
      .o_rdata(gen_rdata)
  );

  vt_ram_1r1w #(
      .WIDTH($bits(gen_row_t)),
      .DEPTH(TX_STREAMS)
  ) u_regen_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_regen_write),
      .i_waddr(i_regen_stream),
      .i_wdata(i_regen_row),
      .i_re   (i_pick_valid),
      .i_raddr(i_pick_stream),
      .o_rdata(regen_rdata)
  );

  // LIVE ROW FLAGS
  always_comb begin
    gen_src_nxt = gen_src_r;
    if (i_gen_write) begin
      gen_src_nxt[i_gen_stream] = 1'b0;
    end
    if (i_regen_write) begin
      gen_src_nxt[i_regen_stream] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_src_r <= '0;
    end else begin
      gen_src_r <= gen_src_nxt;
    end
  end

  // WRITE-BACK BYPASS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_fwd_r <= 1'b0;
    end else begin
      gen_fwd_r <= i_gen_write && (i_gen_stream == i_pick_stream);
    end
  end

  always_ff @(posedge i_clk) begin
    gen_fwd_row_r <= i_gen_row;
  end

  always_comb begin
    if (gen_fwd_r) begin
      o_read_row = gen_fwd_row_r;
    end else if (gen_src_r[i_read_stream]) begin
      o_read_row = gen_row_t'(regen_rdata);
    end else begin
      o_read_row = gen_row_t'(gen_rdata);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_regen_write |-> !(i_pick_valid && (i_pick_stream == i_regen_stream)))
  else $error("vt_sched: pick of a stream in refresh");
`endif

endmodule
