// Launch descriptor queue: a RAM behind a short flop queue that holds the head.
module vt_tx_enc_desc
  import vt_pkg::*;
  import vt_tx_enc_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_push,
    input  frame_desc_t                  i_desc,
    output logic                         o_valid,
    output frame_desc_t                  o_desc,
    input  logic                         i_pop,
    output logic        [DESC_CNT_W-1:0] o_count
);

  // The flop queue takes a push straight while the RAM holds nothing, and
  // otherwise refills from the RAM, one read a cycle with the data a cycle
  // later. Launches are two cycles apart at least, so a head of four keeps
  // ahead of them. Room for every descriptor is kept by the FIFO, which
  // begins a frame only while its descriptor will fit.
  localparam int NEAR_N = 4;
  localparam int NEAR_CNT_W = $clog2(NEAR_N + 1);
  localparam int FAR_AW = $clog2(LAUNCH_DESC_N);
  localparam int FAR_CNT_W = FAR_AW + 1;

  logic                         near_push;
  frame_desc_t                  near_data;
  logic                         near_ready;
  logic        [NEAR_CNT_W-1:0] near_count;
  logic                         far_write;
  logic                         far_read;
  logic                         read_r;  // RAM data arrives in this cycle
  logic        [    FAR_AW-1:0] far_wr_ptr_r;
  logic        [    FAR_AW-1:0] far_rd_ptr_r;
  logic        [ FAR_CNT_W-1:0] far_count_r;  // written and not yet read
  logic                         bypass;
  frame_desc_t                  far_rdata;

  // ROUTING
  // The RAM is left alone in a reset cycle, whose counts may not be known
  // yet.
  assign bypass = (far_count_r == '0) && !read_r && (near_count < NEAR_CNT_W'(NEAR_N));
  assign far_write = i_rst_n && i_push && !bypass;
  assign far_read = i_rst_n && (far_count_r != '0) &&
      ((NEAR_CNT_W + 1)'(near_count) + (NEAR_CNT_W + 1)'(read_r) < (NEAR_CNT_W + 1)'(NEAR_N));
  assign near_push = read_r || (i_push && bypass);
  assign near_data = read_r ? far_rdata : i_desc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r       <= 1'b0;
      far_wr_ptr_r <= '0;
      far_rd_ptr_r <= '0;
      far_count_r  <= '0;
    end else begin
      read_r       <= far_read;
      far_wr_ptr_r <= far_wr_ptr_r + FAR_AW'(far_write);
      far_rd_ptr_r <= far_rd_ptr_r + FAR_AW'(far_read);
      far_count_r  <= far_count_r + FAR_CNT_W'(far_write) - FAR_CNT_W'(far_read);
    end
  end

  // FAR QUEUE
  vt_ram_1r1w #(
      .WIDTH($bits(frame_desc_t)),
      .DEPTH(LAUNCH_DESC_N)
  ) u_far (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (far_write),
      .i_waddr(far_wr_ptr_r),
      .i_wdata(i_desc),
      .i_re   (far_read),
      .i_raddr(far_rd_ptr_r),
      .o_rdata(far_rdata)
  );

  // NEAR QUEUE
  vt_fifo #(
      .WIDTH($bits(frame_desc_t)),
      .DEPTH(NEAR_N)
  ) u_near (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(near_push),
      .o_ready(near_ready),
      .i_data (near_data),
      .o_valid(o_valid),
      .i_ready(i_pop),
      .o_data (o_desc),
      .o_count(near_count)
  );

  assign o_count = DESC_CNT_W'(far_count_r) + DESC_CNT_W'(read_r) + DESC_CNT_W'(near_count);

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) near_push |-> near_ready)
  else $error("vt_tx_enc_desc: head queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) far_write |->
      (int'(far_count_r) < LAUNCH_DESC_N))
  else $error("vt_tx_enc_desc: RAM queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("vt_tx_enc_desc: pop of an empty queue");
  // The queue never runs dry while the RAM holds descriptors.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (far_count_r != '0) |-> o_valid)
  else $error("vt_tx_enc_desc: head queue empty with descriptors in the RAM");
`endif

endmodule
