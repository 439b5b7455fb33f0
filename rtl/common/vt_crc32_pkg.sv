// Ethernet CRC-32 functions and constants.
package vt_crc32_pkg;

  // The raw state is the register before the final complement. A frame starts
  // from CRC32_INIT, and the transmitted FCS is the complement of the raw state,
  // least significant byte first, which is the value zlib's crc32() returns.
  localparam logic [31:0] CRC32_POLY = 32'hEDB8_8320;  // reflected
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC32_RESIDUE = 32'h2144_DF1C;  // final CRC over data and its FCS
  localparam int CRC_LAT = 6;  // vt_crc32_256, eof word to result

  localparam int CRC_DATA_W = 256;
  localparam int CRC_DATA_BYTES = 32;

  typedef logic [31:0][31:0] crc32_smat_t;  // row j: state bits feeding bit j
  typedef logic [31:0][CRC_DATA_W-1:0] crc32_dmat_t;  // row j: data bits feeding bit j

  // STATE UPDATE
  // Advances the raw state over bytes 0 to nbytes-1 of data. Byte 0 is
  // data[7:0] and goes first, least significant bit first. Call it with a
  // constant nbytes so that synthesis folds it into an XOR network.
  function automatic logic [31:0] crc32_next_n(input logic [31:0] state,
                                               input logic [CRC_DATA_W-1:0] data, input int nbytes);
    logic [31:0] crc;
    crc = state;
    for (int index = 0; index < CRC_DATA_W; index++) begin
      if (index < 8 * nbytes) begin
        crc = (crc[0] ^ data[index]) ? ((crc >> 1) ^ CRC32_POLY) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  // Steps the raw state back over nbytes zero bytes. This works because every
  // step with a zero input bit is invertible, as bit 31 of the polynomial is
  // set.
  function automatic logic [31:0] crc32_unadvance(input logic [31:0] state, input int nbytes);
    logic [31:0] crc;
    crc = state;
    for (int index = 0; index < 8 * nbytes; index++) begin
      crc = crc[31] ? {crc[30:0] ^ CRC32_POLY[30:0], 1'b1} : {crc[30:0], 1'b0};
    end
    return crc;
  endfunction

  // SIGNATURE CRC
  // Final CRC of the 16 signature bytes with bytes 0 to 7 zero and bytes 8 to
  // 15 taken from rest (byte 8 is rest[7:0]).
  function automatic logic [31:0] crc32_sig_part(input logic [63:0] rest);
    return ~crc32_next_n(CRC32_INIT, CRC_DATA_W'({rest, 64'h0}), 16);
  endfunction

  // Term to XOR onto crc32_sig_part() once bytes 0 to 7 hold ts (byte 0 is
  // ts[7:0]). By linearity it is the raw CRC of ts and eight zero bytes from a
  // zero state.
  function automatic logic [31:0] crc32_sig_ts_delta(input logic [63:0] ts);
    return crc32_next_n(32'h0, CRC_DATA_W'({64'h0, ts}), 16);
  endfunction

  // MATRIX FORM
  // The engine evaluates its constant steps as XOR masks built at elaboration.
  function automatic crc32_smat_t crc32_zero_matrix(input int nbytes);
    crc32_smat_t matrix;
    logic [31:0] column;
    for (int col = 0; col < 32; col++) begin
      column = crc32_next_n(32'(1) << col, '0, nbytes);
      for (int row = 0; row < 32; row++) begin
        matrix[row][col] = column[row];
      end
    end
    return matrix;
  endfunction

  // A data bit at position col leaves the polynomial in the state, which then
  // moves on over the 8*nbytes-col-1 bits behind it. Walking the columns from
  // the last bit keeps this to one step per column.
  function automatic crc32_dmat_t crc32_data_matrix(input int nbytes);
    crc32_dmat_t matrix;
    logic [31:0] column;
    matrix = '0;
    column = CRC32_POLY;
    for (int col = CRC_DATA_W - 1; col >= 0; col--) begin
      if (col < 8 * nbytes) begin
        for (int row = 0; row < 32; row++) begin
          matrix[row][col] = column[row];
        end
        column = column[0] ? ((column >> 1) ^ CRC32_POLY) : (column >> 1);
      end
    end
    return matrix;
  endfunction

  function automatic logic [31:0] crc32_apply_state(input crc32_smat_t matrix,
                                                    input logic [31:0] state);
    logic [31:0] result;
    for (int row = 0; row < 32; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

  function automatic logic [31:0] crc32_apply_data(input crc32_dmat_t matrix,
                                                   input logic [CRC_DATA_W-1:0] data);
    logic [31:0] result;
    for (int row = 0; row < 32; row++) begin
      result[row] = ^(matrix[row] & data);
    end
    return result;
  endfunction

endpackage
