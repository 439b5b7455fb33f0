// Generation state of every stream, kept in three one-port banks with a live-bank table.
module vt_sched_gen_state
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_pick_try,
    input  logic                    i_pick_valid,
    input  logic     [TX_SID_W-1:0] i_pick_stream,
    input  logic     [         3:0] i_pick_from,
    input  logic     [TX_SID_W-1:0] i_from_stream [4],
    input  logic     [TX_SID_W-1:0] i_read_stream,
    output gen_row_t                o_read_row,
    input  logic                    i_gen_write,
    input  logic     [TX_SID_W-1:0] i_gen_stream,
    input  gen_row_t                i_gen_row,
    input  logic                    i_regen_write,
    input  logic     [TX_SID_W-1:0] i_regen_stream,
    input  gen_row_t                i_regen_row
);

  // The generator and the refresh can write in one cycle while the pick
  // reads, so each of the three goes to its own bank and a table per stream
  // names the bank that holds the live row. A stream can be picked again in
  // the cycle its row is written back, and that row is forwarded because the
  // bank read returns the old one then.
  localparam int BANKS = 3;
  localparam int BANK_W = 2;
  localparam int ROW_W = $bits(gen_row_t);

  logic     [BANK_W-1:0] live_r        [TX_STREAMS];
  logic     [BANK_W-1:0] read_bank;
  logic     [BANK_W-1:0] read_bank_r;
  logic     [BANK_W-1:0] gen_bank;
  logic     [BANK_W-1:0] regen_bank;
  logic                  gen_write;
  logic                  regen_write;
  logic     [ ROW_W-1:0] bank_rdata    [     BANKS];
  logic                  gen_fwd_r;
  gen_row_t              gen_fwd_row_r;

  // BANK CHOICE
  // The writes take the two banks that the read leaves free. The live bank
  // of each pick source is looked up before the pick settles, and the source
  // selects among them. A pick that a kill removes still reads, so that the
  // bank choice waits for no kill. Its row is never used.
  always_comb begin
    read_bank = '0;
    for (int source = 0; source < 4; source++) begin
      if (i_pick_from[source]) begin
        read_bank = read_bank | live_r[i_from_stream[source]];
      end
    end
    gen_write   = i_rst_n && i_gen_write;
    regen_write = i_rst_n && i_regen_write;
    gen_bank    = (i_pick_try && (read_bank == 2'd0)) ? 2'd1 : 2'd0;
    regen_bank  = (i_pick_try && (read_bank != 2'd2)) ? 2'd2 : 2'd1;
  end

  // BANKS
  // Bank 0 is written only by the generator and bank 2 only by the refresh.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic read_here;
    logic gen_here;
    logic regen_here;
    logic take_gen;

    assign read_here  = i_pick_try && (read_bank == BANK_W'(bank));
    assign gen_here   = gen_write && (gen_bank == BANK_W'(bank));
    assign regen_here = regen_write && (regen_bank == BANK_W'(bank));
    assign take_gen   = (bank == 0) || ((bank == 1) && gen_here);

    vt_ram_1p #(
        .WIDTH(ROW_W),
        .DEPTH(TX_STREAMS)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (read_here || gen_here || regen_here),
        .i_we   (gen_here || regen_here),
        .i_addr (read_here ? i_pick_stream : (take_gen ? i_gen_stream : i_regen_stream)),
        .i_wdata(take_gen ? i_gen_row : i_regen_row),
        .o_rdata(bank_rdata[bank])
    );
  end

  // LIVE-BANK TABLE
  // Reset to bank 0, so that the bank choice is always known. A row never
  // written reads undefined data like any unwritten word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < TX_STREAMS; s++) begin
        live_r[s] <= '0;
      end
      read_bank_r <= '0;
    end else begin
      if (gen_write) begin
        live_r[i_gen_stream] <= gen_bank;
      end
      if (regen_write) begin
        live_r[i_regen_stream] <= regen_bank;
      end
      if (i_pick_try) begin
        read_bank_r <= read_bank;
      end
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
    end else if (read_bank_r == 2'd0) begin
      o_read_row = gen_row_t'(bank_rdata[0]);
    end else if (read_bank_r == 2'd1) begin
      o_read_row = gen_row_t'(bank_rdata[1]);
    end else begin
      o_read_row = gen_row_t'(bank_rdata[2]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The bank was chosen at the pick, so the read stream only serves this check.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_pick_valid
  ) |-> (i_read_stream == $past(
      i_pick_stream
  )))
  else $error("vt_sched: read stream is not the one picked");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_regen_write |-> !(i_pick_valid && (i_pick_stream == i_regen_stream)))
  else $error("vt_sched: pick of a stream in refresh");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gen_write && i_regen_write |-> (i_gen_stream != i_regen_stream))
  else $error("vt_sched: generator and refresh write one stream");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_try |-> (read_bank == live_r[i_pick_stream]))
  else $error("vt_sched: live bank of the pick source differs from the picked stream's");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_try |-> (read_bank < 2'(BANKS)))
  else $error("vt_sched: live bank out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gen_bank != regen_bank) && !(i_pick_try && ((read_bank == gen_bank) ||
      (read_bank == regen_bank))))
  else $error("vt_sched: two requests on one bank");
`endif

endmodule
