// Skip counts of the absolute-time streams and the host view of one of them.
module vt_sched_abs_count
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TX_STREAMS-1:0] i_start,      // clears the count
    input  logic [TX_STREAMS-1:0] i_void,       // search results to drop
    // Search results
    input  logic                  i_valid,
    input  logic [  TX_SID_W-1:0] i_stream,
    input  tod_t                  i_last,
    input  logic [    SKIP_W-1:0] i_count,
    output logic                  o_ack,
    // Applied results
    output logic                  o_done,       // a result left the pipeline
    output logic                  o_apply,      // and it counts
    output logic [  TX_SID_W-1:0] o_stream,
    output tod_t                  o_last,
    // Host view
    input  logic [  TX_SID_W-1:0] i_skip_sel,
    output logic [    SKIP_W-1:0] o_skip_count
);

  // A result is read in stage 1, its count registered in stage 2 and the sum
  // written in stage 3. The host view takes the read port in every other
  // cycle, so that a selection shows its count within four cycles.
  logic [TX_STREAMS-1:0] clear_r;  // count reads 0
  logic [TX_STREAMS-1:0] clear_nxt;
  logic                  host_turn_r;
  logic                  host_read_r;
  logic [  TX_SID_W-1:0] host_sel_r;
  logic [    SKIP_W-1:0] skip_count_r;

  // STAGE 1
  logic                  read_fire;
  logic [  TX_SID_W-1:0] count_raddr;
  logic [    SKIP_W-1:0] count_rdata;
  logic                  count_we;
  logic [    SKIP_W-1:0] count_wdata;

  assign read_fire   = i_valid && !host_turn_r;
  assign o_ack       = read_fire;
  assign count_raddr = read_fire ? i_stream : i_skip_sel;

  vt_ram_1r1w #(
      .WIDTH(SKIP_W),
      .DEPTH(TX_STREAMS)
  ) u_count_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (count_we),
      .i_waddr(o_stream),
      .i_wdata(count_wdata),
      .i_re   (i_rst_n),
      .i_raddr(count_raddr),
      .o_rdata(count_rdata)
  );

  logic                s2_valid_r;
  logic [TX_SID_W-1:0] s2_stream_r;
  tod_t                s2_last_r;
  logic [  SKIP_W-1:0] s2_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r  <= 1'b0;
      host_turn_r <= 1'b0;
      host_read_r <= 1'b0;
    end else begin
      s2_valid_r  <= read_fire;
      host_turn_r <= !host_turn_r;
      host_read_r <= !read_fire;
    end
    s2_stream_r <= i_stream;
    s2_last_r   <= i_last;
    s2_count_r  <= i_count;
    host_sel_r  <= i_skip_sel;
  end

  // STAGE 2
  logic                s3_valid_r;
  logic [TX_SID_W-1:0] s3_stream_r;
  tod_t                s3_last_r;
  logic [  SKIP_W-1:0] s3_count_r;
  logic [  SKIP_W-1:0] s3_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
    s3_stream_r <= s2_stream_r;
    s3_last_r   <= s2_last_r;
    s3_count_r  <= s2_count_r;
    s3_base_r   <= clear_r[s2_stream_r] ? '0 : count_rdata;
  end

  // STAGE 3
  logic [SKIP_W:0] sum;

  always_comb begin
    sum         = {1'b0, s3_base_r} + {1'b0, s3_count_r};
    o_done      = s3_valid_r;
    o_apply     = s3_valid_r && !i_void[s3_stream_r];
    o_stream    = s3_stream_r;
    o_last      = s3_last_r;
    count_we    = i_rst_n && o_apply;
    count_wdata = sum[SKIP_W] ? '1 : sum[SKIP_W-1:0];
  end

  // CLEAR FLAGS AND HOST VIEW
  always_comb begin
    clear_nxt = clear_r;
    if (o_apply) begin
      clear_nxt[s3_stream_r] = 1'b0;
    end
    clear_nxt = clear_nxt | i_start;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r      <= '1;
      skip_count_r <= '0;
    end else begin
      clear_r <= clear_nxt;
      if (host_read_r) begin
        skip_count_r <= clear_r[host_sel_r] ? '0 : count_rdata;
      end
    end
  end

  assign o_skip_count = skip_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_fire && (s2_valid_r || s3_valid_r) |->
      (!s2_valid_r || (s2_stream_r != i_stream)) && (!s3_valid_r || (s3_stream_r != i_stream)))
  else $error("vt_sched_abs_count: result read while the same stream is being written");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack |-> i_valid)
  else $error("vt_sched_abs_count: result taken without one");
`endif

endmodule
