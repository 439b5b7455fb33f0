// Behavioural stand-ins for the ASAP7 fakeram macros, for simulation only.
// Read data is unknown in a cycle after the enable was low, as in the
// platform's own models, so a caller that uses stale read data fails.
`define VT_FAKERAM_MODEL(NAME, DEPTH, WIDTH)                          \
module NAME (                                                        \
    output logic [WIDTH-1:0]         rd_out,                         \
    input  logic [$clog2(DEPTH)-1:0] addr_in,                        \
    input  logic                     we_in,                          \
    input  logic [WIDTH-1:0]         wd_in,                          \
    input  logic                     clk,                            \
    input  logic                     ce_in                           \
);                                                                   \
  logic [WIDTH-1:0] mem[DEPTH];                                      \
  always @(posedge clk) begin                                        \
    if (ce_in) begin                                                 \
      if ($isunknown({we_in, addr_in})) begin                        \
        $error("%m: unknown control with the enable high");          \
      end                                                            \
      if (we_in) mem[addr_in] <= wd_in;                              \
      rd_out <= mem[addr_in];                                        \
    end else begin                                                   \
      rd_out <= 'x;                                                  \
    end                                                              \
  end                                                                \
endmodule

`VT_FAKERAM_MODEL(fakeram7_2048x39, 2048, 39)
`VT_FAKERAM_MODEL(fakeram7_256x256, 256, 256)
`VT_FAKERAM_MODEL(fakeram7_256x32, 256, 32)
`VT_FAKERAM_MODEL(fakeram7_256x34, 256, 34)
`VT_FAKERAM_MODEL(fakeram7_128x64, 128, 64)
`VT_FAKERAM_MODEL(fakeram7_64x256, 64, 256)
`VT_FAKERAM_MODEL(fakeram7_64x28, 64, 28)
`VT_FAKERAM_MODEL(fakeram7_64x25, 64, 25)
`VT_FAKERAM_MODEL(fakeram7_64x21, 64, 21)
