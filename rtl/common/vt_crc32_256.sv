// Pipelined Ethernet CRC-32 over 256-bit words, one frame at a time.
module vt_crc32_256
  import vt_crc32_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic                  i_sof,
    input  logic                  i_eof,
    input  logic [           4:0] i_first,      // first frame byte of the sof word
    input  logic [           4:0] i_last,       // last frame byte of the eof word
    input  logic [CRC_DATA_W-1:0] i_data,
    output logic                  o_valid,
    output logic [          31:0] o_crc,
    output logic                  o_residue_ok
);

  localparam int WORD_BYTES = CRC_DATA_BYTES;
  localparam int LEAD_N = 4;  // first byte index 0, 8, 16 or 24
  localparam int TAIL_A_N = 4;  // 0, 8, 16 or 24 tail bytes
  localparam int TAIL_B_N = 8;  // 0 to 7 tail bytes
  localparam logic [31:0] RESIDUE_RAW = ~CRC32_RESIDUE;

  localparam crc32_smat_t ADV_WORD = crc32_zero_matrix(WORD_BYTES);
  localparam crc32_dmat_t DATA_WORD = crc32_data_matrix(WORD_BYTES);

  // INPUT STAGE
  logic                  in_valid_r;
  logic                  in_sof_r;
  logic                  in_eof_r;
  logic [           4:0] in_first_r;
  logic [           4:0] in_last_r;
  logic [CRC_DATA_W-1:0] in_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_sof_r   <= i_sof;
    in_eof_r   <= i_eof;
    in_first_r <= i_first;
    in_last_r  <= i_last;
    in_data_r  <= i_data;
  end

  // DATA TERMS
  logic [CRC_DATA_W-1:0] lead_masked;
  logic [           4:0] end_count;  // 0 stands for 32
  logic [           1:0] tail_a_sel;
  logic [           2:0] tail_b_sel;
  logic [          55:0] tail_b_bytes;
  logic [          31:0] tail_a_cand                   [TAIL_A_N];
  logic [          31:0] tail_b_cand                   [TAIL_B_N];

  always_comb begin
    for (int index = 0; index < WORD_BYTES; index++) begin
      lead_masked[8*index+:8] = (in_sof_r && (5'(index) < in_first_r)) ? 8'h00 :
          in_data_r[8*index+:8];
    end
  end

  assign end_count    = in_last_r + 5'd1;
  assign tail_a_sel   = end_count[4:3];
  assign tail_b_sel   = end_count[2:0];
  assign tail_b_bytes = 56'(lead_masked >> {tail_a_sel, 6'd0});

  for (genvar choice = 0; choice < TAIL_A_N; choice++) begin : g_tail_a_term
    localparam crc32_dmat_t DATA = crc32_data_matrix(8 * choice);
    assign tail_a_cand[choice] = crc32_apply_data(DATA, lead_masked);
  end

  for (genvar choice = 0; choice < TAIL_B_N; choice++) begin : g_tail_b_term
    localparam crc32_dmat_t DATA = crc32_data_matrix(choice);
    assign tail_b_cand[choice] = crc32_apply_data(DATA, CRC_DATA_W'(tail_b_bytes));
  end

  logic        term_valid_r;
  logic        term_sof_r;
  logic        term_eof_r;
  logic        term_tail_r;  // eof word with fewer than 32 frame bytes
  logic [ 1:0] term_lead_r;
  logic [31:0] term_word_r;
  logic [ 1:0] term_a_sel_r;
  logic [31:0] term_a_r;
  logic [ 2:0] term_b_sel_r;
  logic [31:0] term_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    term_sof_r   <= in_sof_r;
    term_eof_r   <= in_eof_r;
    term_tail_r  <= in_eof_r && (in_last_r != 5'd31);
    term_lead_r  <= in_first_r[4:3];
    term_word_r  <= crc32_apply_data(DATA_WORD, lead_masked);
    term_a_sel_r <= tail_a_sel;
    term_a_r     <= tail_a_cand[tail_a_sel];
    term_b_sel_r <= tail_b_sel;
    term_b_r     <= tail_b_cand[tail_b_sel];
  end

  // WORD LOOP
  // The loop holds only the state matrix and one XOR with the data term, about
  // 33 inputs per bit.
  logic [31:0] lead_state[LEAD_N];
  logic [31:0] lead_adv[LEAD_N];
  logic [31:0] crc_r;
  logic [31:0] start_state;
  logic [31:0] word_state;

  // The sof word starts from a state that reaches CRC32_INIT exactly at the
  // first frame byte, so the bytes ahead of it are fed as zeros.
  for (genvar lead = 0; lead < LEAD_N; lead++) begin : g_lead
    localparam logic [31:0] INIT = crc32_unadvance(CRC32_INIT, 8 * lead);
    localparam logic [31:0] INIT_ADV = crc32_next_n(INIT, '0, WORD_BYTES);
    assign lead_state[lead] = INIT;
    assign lead_adv[lead]   = INIT_ADV;
  end

  assign start_state = term_sof_r ? lead_state[term_lead_r] : crc_r;
  assign word_state = (term_sof_r ? lead_adv[term_lead_r] : crc32_apply_state(
      ADV_WORD, crc_r
  )) ^ term_word_r;

  always_ff @(posedge i_clk) begin
    if (term_valid_r && !term_tail_r) begin
      crc_r <= word_state;
    end
  end

  // TAIL
  // An eof word with fewer than 32 frame bytes skips the word loop. Its bytes
  // are taken in two steps, first 0, 8, 16 or 24 and then 0 to 7, each stage
  // choosing one of a few constant matrices.
  logic        tail_valid_r;
  logic [31:0] tail_state_r;
  logic [ 1:0] tail_a_sel_r;
  logic [31:0] tail_a_term_r;
  logic [ 2:0] tail_b_sel_r;
  logic [31:0] tail_b_term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= 1'b0;
    end else begin
      tail_valid_r <= term_valid_r && term_eof_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tail_state_r  <= term_tail_r ? start_state : word_state;
    tail_a_sel_r  <= term_a_sel_r;
    tail_a_term_r <= term_a_r;
    tail_b_sel_r  <= term_b_sel_r;
    tail_b_term_r <= term_b_r;
  end

  logic [31:0] tail_a_adv    [TAIL_A_N];
  logic        part_valid_r;
  logic [31:0] part_state_r;
  logic [ 2:0] part_b_sel_r;
  logic [31:0] part_b_term_r;

  for (genvar choice = 0; choice < TAIL_A_N; choice++) begin : g_tail_a_adv
    localparam crc32_smat_t ADV = crc32_zero_matrix(8 * choice);
    assign tail_a_adv[choice] = crc32_apply_state(ADV, tail_state_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= tail_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    part_state_r  <= tail_a_adv[tail_a_sel_r] ^ tail_a_term_r;
    part_b_sel_r  <= tail_b_sel_r;
    part_b_term_r <= tail_b_term_r;
  end

  logic [31:0] tail_b_adv    [TAIL_B_N];
  logic        final_valid_r;
  logic [31:0] final_state_r;

  for (genvar choice = 0; choice < TAIL_B_N; choice++) begin : g_tail_b_adv
    localparam crc32_smat_t ADV = crc32_zero_matrix(choice);
    assign tail_b_adv[choice] = crc32_apply_state(ADV, part_state_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
    end else begin
      final_valid_r <= part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    final_state_r <= tail_b_adv[part_b_sel_r] ^ part_b_term_r;
  end

  // OUTPUT
  logic        out_valid_r;
  logic [31:0] out_crc_r;
  logic        out_residue_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= final_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_crc_r        <= ~final_state_r;
    out_residue_ok_r <= (final_state_r == RESIDUE_RAW);
  end

  assign o_valid      = out_valid_r;
  assign o_crc        = out_crc_r;
  assign o_residue_ok = out_residue_ok_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (i_valid) begin
      in_frame_r <= !i_eof;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("vt_crc32_256: unknown valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_sof, i_eof, i_first, i_last}
  ))
  else $error("vt_crc32_256: unknown control");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_sof |-> (i_first[2:0] == 3'd0)
  )
  else $error("vt_crc32_256: first byte not on a column");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_sof && i_eof |-> (i_last >= i_first)
  )
  else $error("vt_crc32_256: frame ends before it starts");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_sof |-> !in_frame_r)
  else $error("vt_crc32_256: new frame before the last one ended");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_sof |-> in_frame_r)
  else $error("vt_crc32_256: word outside a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_eof |-> ##CRC_LAT o_valid)
  else $error("vt_crc32_256: result latency");
`endif

endmodule
