// Formal harness of the capture ring banks: one user per bank a cycle, a host read granted within two cycles.
module cap_ring_check
  import vt_pkg::*;
  import vt_cap_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_col_we   [COL_N],
    input logic [RING_COL_W-1:0] i_col_addr [COL_N],
    input logic                  i_hdr_valid,
    input logic [RING_COL_W-1:0] i_hdr_pos,
    input logic                  i_rd_valid,
    input logic [          15:2] i_rd_addr
);

  logic             o_hdr_grant;
  logic             o_rd_grant;
  logic             o_rd_valid;
  logic [     31:0] o_rd_data;
  logic [COL_W-1:0] col_data   [COL_N];

  always_comb begin
    for (int col = 0; col < COL_N; col++) begin
      col_data[col] = '0;
    end
  end

  vt_cap_ring u_ring (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_col_we   (i_col_we),
      .i_col_addr (i_col_addr),
      .i_col_data (col_data),
      .i_hdr_valid(i_hdr_valid),
      .i_hdr_pos  (i_hdr_pos),
      .i_hdr_data ('0),
      .o_hdr_grant(o_hdr_grant),
      .i_rd_valid (i_rd_valid),
      .i_rd_addr  (i_rd_addr),
      .o_rd_grant (o_rd_grant),
      .o_rd_valid (o_rd_valid),
      .o_rd_data  (o_rd_data)
  );

  // RESET IN THE FIRST CYCLE
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // FRAME BYTES AND HOST
  // Frame columns of one cycle fall on different banks, and no bank takes
  // frame bytes in three cycles in a row. A host read is held until granted.
  logic [RING_BANKS-1:0] busy;
  logic [RING_BANKS-1:0] busy_r;
  logic [RING_BANKS-1:0] busy_rr;
  logic                  rd_wait_r;
  logic [         15:2] rd_addr_r;
  logic [          1:0] rd_age_r;

  always_comb begin
    busy = '0;
    for (int col = 0; col < COL_N; col++) begin
      if (i_col_we[col]) begin
        busy[i_col_addr[col][BANK_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    busy_r    <= i_rst_n ? busy : '0;
    busy_rr   <= busy_r;
    rd_wait_r <= i_rst_n && i_rd_valid && !o_rd_grant;
    rd_addr_r <= i_rd_addr;
    rd_age_r  <= (i_rst_n && i_rd_valid && !o_rd_grant) ? rd_age_r + 1'b1 : '0;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    for (int col = 0; col < COL_N; col++) begin
      for (int other = col + 1; other < COL_N; other++) begin
        if (i_col_we[col] && i_col_we[other]) begin
          assume (i_col_addr[col][BANK_W-1:0] != i_col_addr[other][BANK_W-1:0]);
        end
      end
    end
    assume ((busy & busy_r & busy_rr) == '0);
    if (rd_wait_r) begin
      assume (i_rd_valid && (i_rd_addr == rd_addr_r));
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // a read waits at most two cycles
      assert (rd_age_r < 2'd3);
      if (i_rd_valid && (rd_age_r == 2'd2)) begin
        assert (o_rd_grant);
      end

      // frame bytes always written, nothing else on their bank
      for (int bank = 0; bank < RING_BANKS; bank++) begin
        if (busy[bank]) begin
          assert (u_ring.data_we[bank]);
          assert (!(o_rd_grant && (u_ring.rd_bank == BANK_W'(bank))));
          assert (!(o_hdr_grant && ((u_ring.hdr_bank[0] == BANK_W'(bank)) ||
                                    (u_ring.hdr_bank[1] == BANK_W'(bank)))));
        end
      end

      // a header never meets the host read
      if (o_hdr_grant && o_rd_grant) begin
        assert ((u_ring.hdr_bank[0] != u_ring.rd_bank) && (u_ring.hdr_bank[1] != u_ring.rd_bank));
      end
    end
  end

endmodule
