// Committed state of every stream with a bypass for the refresh read.
module vt_sched_com_state
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_write,
    input  logic     [TX_SID_W-1:0] i_write_stream,
    input  com_row_t                i_write_row,
    input  logic                    i_read_valid,
    input  logic     [TX_SID_W-1:0] i_read_stream,
    output com_row_t                o_read_row
);

  // The refresh reads a row one cycle ahead of its table response. A release
  // written to that row in the same cycle is forwarded, because the RAM
  // returns the old row then.
  logic     [$bits(com_row_t)-1:0] com_rdata;
  logic                            com_fwd_r;
  com_row_t                        com_fwd_row_r;

  vt_ram_1r1w #(
      .WIDTH($bits(com_row_t)),
      .DEPTH(TX_STREAMS)
  ) u_com_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n && i_write),
      .i_waddr(i_write_stream),
      .i_wdata(i_write_row),
      .i_re   (i_read_valid),
      .i_raddr(i_read_stream),
      .o_rdata(com_rdata)
  );

  // WRITE-BACK BYPASS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      com_fwd_r <= 1'b0;
    end else begin
      com_fwd_r <= i_write && (i_write_stream == i_read_stream);
    end
  end

  always_ff @(posedge i_clk) begin
    com_fwd_row_r <= i_write_row;
  end

  assign o_read_row = com_fwd_r ? com_fwd_row_r : com_row_t'(com_rdata);

endmodule
