// One-port RAM, behavioural or tiled from the ASAP7 macros.
module vt_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Read data is valid in the cycle after a read (i_en && !i_we) and must not
  // be used in any other cycle, because a macro drives unknown data then.
`ifdef VT_ASAP7_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // MACRO TABLE
  // Cost is the placed area in square micrometres with the 2 um halo, so the
  // cheapest tiling wins and ties go to the fewer, deeper macros listed first.
  localparam int MACRO_N = 9;
  localparam int MACRO_DEPTH[MACRO_N] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int MACRO_WIDTH[MACRO_N] = '{39, 256, 32, 34, 64, 256, 28, 25, 21};
  localparam int MACRO_COST[MACRO_N] = '{4151, 3278, 569, 595, 530, 1892, 186, 171, 145};

  // Only the low bits of kind index the table.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int tiles(input int kind);
    return ((DEPTH + MACRO_DEPTH[kind] - 1) / MACRO_DEPTH[kind]) *
        ((WIDTH + MACRO_WIDTH[kind] - 1) / MACRO_WIDTH[kind]);
  endfunction

  function automatic int best_macro();
    int best;
    best = 0;
    for (int kind = 1; kind < MACRO_N; kind++) begin
      if (tiles(kind) * MACRO_COST[kind] < tiles(best) * MACRO_COST[best]) begin
        best = kind;
      end
    end
    return best;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (USE_MACRO) begin : g_macro
      localparam int KIND = best_macro();
      localparam int TILE_DEPTH = MACRO_DEPTH[KIND];
      localparam int TILE_WIDTH = MACRO_WIDTH[KIND];
      localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam int ROW_SLOTS = 1 << ROW_W;  // rows rounded up to a power of two
      localparam int PAD_W = COLS * TILE_WIDTH;
      localparam int FULL_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;

      logic [ PAD_W-1:0] wdata_pad;
      // Padding bits of the last column are read but dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [ PAD_W-1:0] rdata_row [ROW_SLOTS];
      /* verilator lint_on UNUSEDSIGNAL */
      logic [ ROW_W-1:0] row_sel;
      logic [FULL_W-1:0] addr_full;

      assign wdata_pad = PAD_W'(i_wdata);
      assign addr_full = FULL_W'(i_addr);

      // Row select
      // The read mux has a power-of-two number of inputs, the spare ones tied
      // to zero, and a single row has no select at all, so no index runs past
      // the end of the array.
      if (ROWS > 1) begin : g_rows
        logic [ROW_W-1:0] row_sel_r;

        assign row_sel = ROW_W'(addr_full >> TILE_ADDR_W);

        always_ff @(posedge i_clk) begin
          if (i_en && !i_we) begin
            row_sel_r <= row_sel;
          end
        end

        assign o_rdata = rdata_row[row_sel_r][WIDTH-1:0];
      end else begin : g_one_row
        assign row_sel = '0;
        assign o_rdata = rdata_row[0][WIDTH-1:0];
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        for (genvar col = 0; col < COLS; col++) begin : g_col
          // Only TILE_WIDTH bits of the common macro port are driven.
          /* verilator lint_off UNUSEDSIGNAL */
          logic [255:0] tile_rdata;
          /* verilator lint_on UNUSEDSIGNAL */

          vt_ram_macro #(
              .KIND(KIND)
          ) u_macro (
              .i_clk  (i_clk),
              .i_ce   (i_en && (row_sel == ROW_W'(row))),
              .i_we   (i_we),
              .i_addr (11'(addr_full[TILE_ADDR_W-1:0])),
              .i_wdata(256'(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH])),
              .o_rdata(tile_rdata)
          );

          assign rdata_row[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata[TILE_WIDTH-1:0];
        end
      end

      for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_spare_row
        assign rdata_row[row] = '0;
      end

    end else begin : g_flops
      logic [WIDTH-1:0] mem[DEPTH];

      always_ff @(posedge i_clk) begin
        if (i_en) begin
          if (i_we) begin
            mem[i_addr] <= i_wdata;
          end else begin
            o_rdata <= mem[i_addr];
          end
        end
      end
    end
  endgenerate

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("vt_ram_1p: unknown control");
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("vt_ram_1p: address out of range");
`endif

endmodule
