// Capture ring: eight column banks shared by frame bytes, headers and host reads.
module vt_cap_ring
  import vt_pkg::*;
  import vt_cap_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // frame bytes, never held
    input  logic                  i_col_we   [COL_N],
    input  logic [RING_COL_W-1:0] i_col_addr [COL_N],
    input  logic [     COL_W-1:0] i_col_data [COL_N],
    // headers
    input  logic                  i_hdr_valid,
    input  logic [RING_COL_W-1:0] i_hdr_pos,
    input  logic [     HDR_W-1:0] i_hdr_data,
    output logic                  o_hdr_grant,
    // host reads of one 32-bit word
    input  logic                  i_rd_valid,
    input  logic [          15:2] i_rd_addr,
    output logic                  o_rd_grant,
    output logic                  o_rd_valid,
    output logic [          31:0] o_rd_data
);

  // Frame bytes come first, because the receive path never waits. Four
  // consecutive ring columns always fall on four different banks, and a bank
  // is never written by frame bytes in three cycles in a row, so a host read
  // waits at most two cycles.

  // FRAME BYTES
  logic             data_we [RING_BANKS];
  logic [ROW_W-1:0] data_row[RING_BANKS];
  logic [COL_W-1:0] data_wd [RING_BANKS];

  always_comb begin
    for (int bank = 0; bank < RING_BANKS; bank++) begin
      data_we[bank]  = 1'b0;
      data_row[bank] = '0;
      data_wd[bank]  = '0;
      for (int col = 0; col < COL_N; col++) begin
        if (i_col_we[col] && (i_col_addr[col][BANK_W-1:0] == BANK_W'(bank))) begin
          data_we[bank]  = 1'b1;
          data_row[bank] = i_col_addr[col][RING_COL_W-1:BANK_W];
          data_wd[bank]  = i_col_data[col];
        end
      end
    end
  end

  // HOST READ
  logic [BANK_W-1:0] rd_bank;
  logic [ ROW_W-1:0] rd_row;

  assign rd_bank    = i_rd_addr[5:3];
  assign rd_row     = i_rd_addr[15:6];
  assign o_rd_grant = i_rd_valid && !data_we[rd_bank];

  // HEADERS
  logic [RING_COL_W-1:0] hdr_pos_next;
  logic [    BANK_W-1:0] hdr_bank     [HDR_COLS];
  logic [     ROW_W-1:0] hdr_row      [HDR_COLS];
  logic                  hdr_clash;

  assign hdr_pos_next = i_hdr_pos + 1'b1;
  assign hdr_bank[0]  = i_hdr_pos[BANK_W-1:0];
  assign hdr_row[0]   = i_hdr_pos[RING_COL_W-1:BANK_W];
  assign hdr_bank[1]  = hdr_pos_next[BANK_W-1:0];
  assign hdr_row[1]   = hdr_pos_next[RING_COL_W-1:BANK_W];

  always_comb begin
    hdr_clash = 1'b0;
    for (int part = 0; part < HDR_COLS; part++) begin
      if (data_we[hdr_bank[part]] || (o_rd_grant && (rd_bank == hdr_bank[part]))) begin
        hdr_clash = 1'b1;
      end
    end
  end

  assign o_hdr_grant = i_hdr_valid && !hdr_clash;

  // BANKS
  logic [COL_W-1:0] bank_rdata[RING_BANKS];

  for (genvar bank = 0; bank < RING_BANKS; bank++) begin : g_bank
    logic             hdr_we;
    logic [ROW_W-1:0] hdr_row_here;
    logic [COL_W-1:0] hdr_wd;
    logic             rd_en;

    always_comb begin
      hdr_we       = 1'b0;
      hdr_row_here = '0;
      hdr_wd       = '0;
      for (int part = 0; part < HDR_COLS; part++) begin
        if (o_hdr_grant && (hdr_bank[part] == BANK_W'(bank))) begin
          hdr_we       = 1'b1;
          hdr_row_here = hdr_row[part];
          hdr_wd       = i_hdr_data[COL_W*part+:COL_W];
        end
      end
    end

    assign rd_en = o_rd_grant && (rd_bank == BANK_W'(bank));

    vt_ram_1p #(
        .WIDTH(COL_W),
        .DEPTH(BANK_ROWS)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (data_we[bank] || hdr_we || rd_en),
        .i_we   (data_we[bank] || hdr_we),
        .i_addr (data_we[bank] ? data_row[bank] : hdr_we ? hdr_row_here : rd_row),
        .i_wdata(data_we[bank] ? data_wd[bank] : hdr_wd),
        .o_rdata(bank_rdata[bank])
    );
  end

  // READ DATA
  logic              rd_valid_r;
  logic [BANK_W-1:0] rd_bank_r;
  logic              rd_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= o_rd_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_rd_grant) begin
      rd_bank_r <= rd_bank;
      rd_half_r <= i_rd_addr[2];
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_data  = rd_half_r ? bank_rdata[rd_bank_r][63:32] : bank_rdata[rd_bank_r][31:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar col = 0; col < COL_N; col++) begin : g_col_check
    for (genvar other = col + 1; other < COL_N; other++) begin : g_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_col_we[col] && i_col_we[other] |->
          i_col_addr[col][BANK_W-1:0] != i_col_addr[other][BANK_W-1:0])
      else $error("vt_cap_ring: two frame columns on one bank");
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && !o_rd_grant |=> i_rd_valid && $stable(
      i_rd_addr
  ))
  else $error("vt_cap_ring: read request dropped before its grant");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> ##[0:2] o_rd_grant)
  else $error("vt_cap_ring: host read waited more than two cycles");
  for (genvar bank = 0; bank < RING_BANKS; bank++) begin : g_bank_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) data_we[bank] |->
        !(o_rd_grant && (rd_bank == BANK_W'(bank))) && !(o_hdr_grant &&
        ((hdr_bank[0] == BANK_W'(bank)) || (hdr_bank[1] == BANK_W'(bank)))))
    else $error("vt_cap_ring: bank %0d shared with frame bytes", bank);
  end
`endif

endmodule
