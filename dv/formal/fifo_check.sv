// Formal harness of the flop FIFO: one tracked entry leaves in order and intact.
module fifo_check #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick     // tracks the entry pushed in this cycle
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               o_ready;
  logic               o_valid;
  logic [  WIDTH-1:0] o_data;
  logic [COUNT_W-1:0] o_count;

  vt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  // RESET IN THE FIRST CYCLE
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // TRACKED ENTRY
  logic               push;
  logic               pop;
  logic               tracking_r;
  logic [  WIDTH-1:0] value_r;
  logic [COUNT_W-1:0] ahead_r;  // entries still in front of it
  logic               stalled_r;
  logic [  WIDTH-1:0] stalled_data_r;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    stalled_r      <= i_rst_n && o_valid && !i_ready;
    stalled_data_r <= o_data;
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
    end else if (!tracking_r) begin
      tracking_r <= push && i_pick;
      value_r    <= i_data;
      ahead_r    <= o_count - COUNT_W'(pop);
    end else if (pop) begin
      tracking_r <= (ahead_r != '0);
      ahead_r    <= ahead_r - 1'b1;
    end
  end

  // PROPERTIES
  logic [PTR_W-1:0] slot;

  always_comb begin
    slot = PTR_W'((32'(u_fifo.rd_ptr_r) + 32'(ahead_r)) % DEPTH);
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // order and data
      if (tracking_r && pop && (ahead_r == '0)) begin
        assert (o_data == value_r);
      end
      if (tracking_r) begin
        assert (ahead_r < o_count);
        assert (u_fifo.mem[slot] == value_r);
      end

      // no overflow or underflow
      assert (o_count <= COUNT_W'(DEPTH));
      assert (!(push && (o_count == COUNT_W'(DEPTH))));
      assert (!(pop && (o_count == '0)));
      assert (32'(o_count) % DEPTH ==
              (32'(u_fifo.wr_ptr_r) + DEPTH - 32'(u_fifo.rd_ptr_r)) % DEPTH);
      assert (32'(u_fifo.wr_ptr_r) < DEPTH);
      assert (32'(u_fifo.rd_ptr_r) < DEPTH);

      // output held while stalled
      if (stalled_r) begin
        assert (o_valid && (o_data == stalled_data_r));
      end
    end
  end

endmodule
