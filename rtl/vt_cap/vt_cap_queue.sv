// Flop queue that takes several entries a cycle and gives one.
module vt_cap_queue #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 8,
    parameter  int PUSH_N  = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push [PUSH_N],  // taken in index order
    input  logic [  WIDTH-1:0] i_data [PUSH_N],
    output logic               o_valid,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int STEP_W = $clog2(PUSH_N + 1);
  localparam int SLOTS = 1 << PTR_W;  // depth rounded up to a power of two

  logic [  WIDTH-1:0] mem      [ DEPTH];
  logic [  WIDTH-1:0] read_view[ SLOTS];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [ STEP_W-1:0] pushed;
  logic [  PTR_W-1:0] slot     [PUSH_N];
  logic               pop;

  // Pointer plus a step below DEPTH, wrapped
  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr,
                                               input logic [STEP_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(step);
    if (sum >= (PTR_W + 1)'(DEPTH)) begin
      sum = sum - (PTR_W + 1)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  assign pop = o_valid && i_pop;

  // SLOTS
  always_comb begin
    pushed = '0;
    for (int index = 0; index < PUSH_N; index++) begin
      slot[index] = advance(wr_ptr_r, pushed);
      pushed = pushed + STEP_W'(i_push[index]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < PUSH_N; index++) begin
      if (i_push[index]) begin
        mem[slot[index]] <= i_data[index];
      end
    end
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= advance(wr_ptr_r, pushed);
      rd_ptr_r <= advance(rd_ptr_r, STEP_W'(pop));
      count_r  <= count_r + COUNT_W'(pushed) - COUNT_W'(pop);
    end
  end

  // READ MUX
  // Spare inputs of the power-of-two mux are tied to zero, so no pointer
  // value reads past the end of the array.
  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_read_view
    if (entry < DEPTH) begin : g_used
      assign read_view[entry] = mem[entry];
    end else begin : g_spare
      assign read_view[entry] = '0;
    end
  end

  assign o_valid = count_r != '0;
  assign o_data  = read_view[rd_ptr_r];
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (COUNT_W + 1)'(count_r) + (COUNT_W + 1)'(pushed) - (COUNT_W + 1)'(pop) <= (COUNT_W + 1)'(DEPTH))
  else $error("vt_cap_queue: overflow");
`endif

endmodule
