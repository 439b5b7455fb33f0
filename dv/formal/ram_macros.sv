// Macro stand-ins for formal runs: read data is free in a cycle after the enable was low.
`define VT_FORMAL_FAKERAM(NAME, DEPTH, WIDTH)                         \
module NAME (                                                        \
    output logic [WIDTH-1:0]         rd_out,                         \
    input  logic [$clog2(DEPTH)-1:0] addr_in,                        \
    input  logic                     we_in,                          \
    input  logic [WIDTH-1:0]         wd_in,                          \
    input  logic                     clk,                            \
    input  logic                     ce_in                           \
);                                                                   \
  logic [WIDTH-1:0] mem[DEPTH];                                      \
  (* anyseq *) logic [WIDTH-1:0] stale;                              \
  logic [WIDTH-1:0] read_r;                                          \
  logic ce_r;                                                        \
  always_ff @(posedge clk) begin                                     \
    ce_r <= ce_in;                                                   \
    if (ce_in) begin                                                 \
      if (we_in) mem[addr_in] <= wd_in;                              \
      read_r <= mem[addr_in];                                        \
    end                                                              \
  end                                                                \
  assign rd_out = ce_r ? read_r : stale;                             \
endmodule

`VT_FORMAL_FAKERAM(fakeram7_2048x39, 2048, 39)
`VT_FORMAL_FAKERAM(fakeram7_256x256, 256, 256)
`VT_FORMAL_FAKERAM(fakeram7_256x32, 256, 32)
`VT_FORMAL_FAKERAM(fakeram7_256x34, 256, 34)
`VT_FORMAL_FAKERAM(fakeram7_128x64, 128, 64)
`VT_FORMAL_FAKERAM(fakeram7_64x256, 64, 256)
`VT_FORMAL_FAKERAM(fakeram7_64x28, 64, 28)
`VT_FORMAL_FAKERAM(fakeram7_64x25, 64, 25)
`VT_FORMAL_FAKERAM(fakeram7_64x21, 64, 21)
