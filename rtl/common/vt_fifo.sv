// Synchronous flop FIFO with valid and ready on both sides.
module vt_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam int SLOTS = 1 << PTR_W;  // depth rounded up to a power of two

  logic [  WIDTH-1:0] mem        [DEPTH];
  logic [  WIDTH-1:0] read_view  [SLOTS];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push;
  logic               pop;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // POINTERS
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_SLOT) ? '0 : wr_ptr_r + 1'b1;
    end

    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_SLOT) ? '0 : rd_ptr_r + 1'b1;
    end

    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem[wr_ptr_r] <= i_data;
    end
  end

  // READ MUX
  // The mux has a power-of-two number of inputs, the spare ones tied to zero,
  // so no pointer value reads past the end of the array.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_read_view
    if (slot < DEPTH) begin : g_used
      assign read_view[slot] = mem[slot];
    end else begin : g_spare
      assign read_view[slot] = '0;
    end
  end

  assign o_ready = (count_r != FULL_COUNT);
  assign o_valid = (count_r != '0);
  assign o_data  = read_view[rd_ptr_r];
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH)
  else $error("vt_fifo: count past depth");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == FULL_COUNT) |-> !push)
  else $error("vt_fifo: overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == '0) |-> !pop)
  else $error("vt_fifo: underflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("vt_fifo: output changed while stalled");
  // Order kept: an entry pushed with n entries ahead of it is the output at
  // the n+1th pop after its push, with the data it was pushed with. The
  // reset is also part of every step of the sequence, because the simulator
  // neither ends a running attempt nor skips a new one when the disable
  // condition is true.
  // The local variables of this sequence are misread by Verilator, which
  // fires on correct traffic, so the property runs in the simulator only.
`ifndef VERILATOR
  // verilog_format: off
  // verilator lint_off SIDEEFFECT
  property p_order;
    logic [WIDTH-1:0] value;
    logic [COUNT_W-1:0] ahead;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && push, value = i_data, ahead = count_r - COUNT_W'(pop))
    ##1 (i_rst_n && (!pop || (ahead != '0)), ahead = ahead - COUNT_W'(pop))[*0:$]
    ##1 (i_rst_n && pop && (ahead == '0)) |-> (o_data === value);
  endproperty
  assert property (p_order)
  else $error("vt_fifo: entry out of order or changed");
  // verilator lint_on SIDEEFFECT
  // verilog_format: on
`endif
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("vt_fifo: unknown input valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(i_ready))
  else $error("vt_fifo: unknown output ready");
`endif

endmodule
