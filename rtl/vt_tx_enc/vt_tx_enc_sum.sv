// Launch-time stamp, signature CRC and transport checksum of each starting frame.
module vt_tx_enc_sum
  import vt_pkg::*;
  import vt_crc32_pkg::*;
  import vt_tx_enc_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  start_t        i_start,
    input  ts_t           i_col_ts [ COL_N],
    // Valid for the slot from the cycle after its start, the checksum one
    // cycle later, and held until the slot starts its next frame.
    output logic   [63:0] o_stamp  [SLOT_N],  // signature bytes 0 to 7, byte 0 in bits 7:0
    output logic   [31:0] o_sig_crc[SLOT_N],
    output logic   [15:0] o_csum   [SLOT_N]   // field value, high byte first on the wire
);

  localparam int SUM_WORDS = SIG_LAUNCH_BYTES / 2;

  // STAMP CRC
  // The stamp term of the signature CRC is linear in the stamp, so it is
  // formed from one constant mask per CRC bit. Each bit is then a balanced XOR
  // tree rather than the serial chain of the bit-wise form.
  typedef logic [31:0][63:0] stamp_mask_t;

  function automatic stamp_mask_t stamp_crc_masks();
    stamp_mask_t masks;
    logic [31:0] column;
    masks = '0;
    for (int index = 0; index < 64; index++) begin
      column = crc32_sig_ts_delta(64'(1) << index);
      for (int row = 0; row < 32; row++) begin
        masks[row][index] = column[row];
      end
    end
    return masks;
  endfunction

  localparam stamp_mask_t STAMP_CRC_MASK = stamp_crc_masks();

  function automatic logic [31:0] stamp_crc(input logic [63:0] stamp);
    logic [31:0] crc;
    for (int row = 0; row < 32; row++) begin
      crc[row] = ^(stamp & STAMP_CRC_MASK[row]);
    end
    return crc;
  endfunction

  function automatic logic [63:0] sig_ts_bytes(input ts_t ts);
    logic [63:0] bytes;
    for (int index = 0; index < 4; index++) begin
      bytes[8*index+:8]     = ts.sec[8*(3-index)+:8];
      bytes[8*(4+index)+:8] = ts.ns[8*(3-index)+:8];
    end
    return bytes;
  endfunction

  // ONE'S-COMPLEMENT CARRY-SAVE ADDER
  // The carry out of bit 15 wraps into bit 0, because 2^16 is 1 modulo
  // 0xFFFF. The two outputs are zero only when all three inputs are.
  typedef struct packed {
    logic [15:0] carry;
    logic [15:0] sum;
  } csa_t;

  function automatic csa_t csa(input logic [15:0] a, input logic [15:0] b, input logic [15:0] c);
    csa_t        result;
    logic [15:0] major;
    major        = (a & b) | (a & c) | (b & c);
    result.sum   = a ^ b ^ c;
    result.carry = {major[14:0], major[15]};
    return result;
  endfunction

  // SELECT, CRC AND CARRY-SAVE SUM
  // The launch-time bytes enter the sum as words formed from signature byte
  // 0 on. A signature an odd number of bytes from the transport header puts
  // each byte in the other half of its word, and a byte swap of a word is
  // its multiple by 2^8 modulo 0xFFFF, so the words are swapped instead.
  logic [                63:0]       stamp;
  logic [                31:0]       sig_crc;
  logic [SIG_LAUNCH_BYTES-1:0][ 7:0] launch_bytes;
  logic [       SUM_WORDS-1:0][15:0] words;
  csa_t                              stamp_x1;
  csa_t                              stamp_x2;
  csa_t                              stamp_x3;
  csa_t                              crc_y1;
  csa_t                              crc_y2;

  always_comb begin
    logic [7:0] high;
    logic [7:0] low;

    stamp   = sig_ts_bytes(i_col_ts[i_start.col]);
    sig_crc = i_start.desc.sig_crc_part ^ stamp_crc(stamp);

    for (int index = 0; index < SIG_STAMP_BYTES; index++) begin
      launch_bytes[index] = stamp[8*index+:8];
    end
    for (int index = 0; index < SIG_CRC_BYTES; index++) begin
      launch_bytes[SIG_STAMP_BYTES+index] = sig_crc[8*index+:8];
    end

    for (int word = 0; word < SUM_WORDS; word++) begin
      high = i_start.desc.csum_sig_mask[2*word] ? launch_bytes[2*word] : 8'h00;
      low = i_start.desc.csum_sig_mask[2*word+1] ? launch_bytes[2*word+1] : 8'h00;
      words[word] = i_start.desc.csum_sig_odd ? {low, high} : {high, low};
    end

    // Stamp words first, so that only the last two levels wait for the CRC
    stamp_x1 = csa(i_start.desc.csum_part, words[0], words[1]);
    stamp_x2 = csa(words[2], words[3], stamp_x1.sum);
    stamp_x3 = csa(stamp_x1.carry, stamp_x2.sum, stamp_x2.carry);
    crc_y1   = csa(stamp_x3.sum, stamp_x3.carry, words[4]);
    crc_y2   = csa(crc_y1.sum, crc_y1.carry, words[5]);
  end

  logic [63:0] stamp_r     [SLOT_N];
  logic [31:0] sig_crc_r   [SLOT_N];
  logic        sum_valid_r;
  logic        sum_slot_r;
  logic        sum_udp_r;
  csa_t        sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= i_start.valid && (i_start.desc.csum_kind != L4_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_slot_r <= i_start.slot;
    sum_udp_r  <= (i_start.desc.csum_kind == L4_UDP);
    sum_r      <= crc_y2;
    if (i_start.valid) begin
      stamp_r[i_start.slot]   <= stamp;
      sig_crc_r[i_start.slot] <= sig_crc;
    end
  end

  // FOLD AND COMPLEMENT
  // The end-around carry is taken by selecting between the sum and the sum
  // plus one. The folded sum is 0 only if every word was, so a field of
  // 0x0000 means a sum of 0xFFFF, which UDP sends as 0xFFFF.
  logic [16:0] fold_plain;
  logic [15:0] fold_plus;
  logic [15:0] fold;
  logic [15:0] field;
  logic [15:0] csum_r     [SLOT_N];

  always_comb begin
    fold_plain = {1'b0, sum_r.sum} + {1'b0, sum_r.carry};
    fold_plus  = sum_r.sum + sum_r.carry + 16'd1;
    fold       = fold_plain[16] ? fold_plus : fold_plain[15:0];
    field      = ~fold;
    if (sum_udp_r && (field == 16'h0000)) begin
      field = 16'hFFFF;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      csum_r[sum_slot_r] <= field;
    end
  end

  assign o_stamp   = stamp_r;
  assign o_sig_crc = sig_crc_r;
  assign o_csum    = csum_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Residue modulo 0xFFFF, with 0xFFFF taken as 0
  function automatic logic [15:0] residue(input logic [31:0] value);
    logic [31:0] folded;
    folded = value;
    while (folded > 32'hFFFF) begin
      folded = 32'(folded[15:0]) + 32'(folded[31:16]);
    end
    return (folded == 32'hFFFF) ? 16'h0000 : folded[15:0];
  endfunction

  logic [31:0] plain_sum;

  // The carry-save form keeps the sum modulo 0xFFFF.
  always_comb begin
    plain_sum = 32'(i_start.desc.csum_part);
    for (int word = 0; word < SUM_WORDS; word++) begin
      plain_sum = plain_sum + 32'(words[word]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start.valid |-> (residue(
      32'(crc_y2.sum) + 32'(crc_y2.carry)
  ) == residue(
      plain_sum
  )))
  else $error("vt_tx_enc_sum: carry-save sum off modulo 0xFFFF");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start.valid |=> !i_start.valid)
  else $error("vt_tx_enc_sum: starts in consecutive cycles");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> (fold != 16'h0000))
  else $error("vt_tx_enc_sum: transport sum of zero words");
`endif

endmodule
