// One part of the stream table: two banks of word lanes and the bank copy.
module vt_regs_tbl
  import vt_pkg::*;
#(
    localparam int LANES  = TBL_ROW_W / 32,
    localparam int LANE_W = $clog2(LANES)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_tx_reset,
    input  logic                    i_active,
    // CONSUMER
    input  tbl_req_t                i_req,
    output tbl_rsp_t                o_rsp,
    // HOST
    input  logic                    i_host_en,
    input  logic                    i_host_we,
    input  logic     [TX_SID_W-1:0] i_host_row,
    input  logic     [  LANE_W-1:0] i_host_lane,
    input  logic     [        31:0] i_host_wdata,
    output logic     [        31:0] o_host_rdata,
    // BANK COPY
    input  logic                    i_copy_start,
    output logic                    o_copy_busy
);

  localparam int ROWS = TX_STREAMS;
  localparam int BANKS = 2;
  localparam int SLOT_WAIT_MAX = 3;  // consumer cycles between forced copy slots
  localparam int SLOT_WAIT_W = 2;

  logic                   shadow;

  // COPY STATE
  logic                   copy_active_r;
  logic                   copy_active_nxt;
  logic                   copy_reads_done_r;
  logic                   copy_reads_done_nxt;
  logic [   TX_SID_W-1:0] copy_row_r;
  logic [   TX_SID_W-1:0] copy_row_nxt;
  logic [SLOT_WAIT_W-1:0] slot_wait_r;
  logic [SLOT_WAIT_W-1:0] slot_wait_nxt;
  logic                   copy_force;
  logic                   copy_rd;

  // PIPELINE
  logic                   cons_s1_r;
  logic                   cons_bank_s1_r;
  logic                   rd_bank_s1_r;
  logic                   copy_s1_r;
  logic [   TX_SID_W-1:0] copy_row_s1_r;
  logic                   host_bank_s1_r;
  logic [     LANE_W-1:0] host_lane_s1_r;
  logic                   rvalid_s2_r;
  logic                   bank_s2_r;
  logic [  TBL_ROW_W-1:0] rdata_s2_r;
  logic                   copy_s2_r;
  logic [   TX_SID_W-1:0] copy_row_s2_r;

  // BANK PORTS
  logic                   cons_req;
  logic                   copy_hold;
  logic [      BANKS-1:0] ready;
  logic                   gnt;
  logic [      BANKS-1:0] cons_hit;
  logic [      BANKS-1:0] copy_rd_hit;
  logic [      BANKS-1:0] copy_wr_hit;
  logic [      BANKS-1:0] host_hit;
  logic [      LANES-1:0] lane_en             [BANKS];
  logic [      BANKS-1:0] bank_we;
  logic [   TX_SID_W-1:0] bank_addr           [BANKS];
  logic [  TBL_ROW_W-1:0] bank_wdata          [BANKS];
  logic [  TBL_ROW_W-1:0] bank_rdata          [BANKS];

  assign shadow = !i_active;

  // SLOT ARBITRATION
  // The copy takes an idle consumer cycle, and every fourth cycle by force,
  // so a row is copied at least every four cycles under any request pattern.
  // Ready is formed from registers alone and is low while CTRL holds the
  // transmit path in reset, because the consumers do not gate their requests
  // with their reset.
  assign copy_force = (slot_wait_r == SLOT_WAIT_W'(SLOT_WAIT_MAX));
  assign copy_hold = copy_active_r && !copy_reads_done_r && copy_force;
  assign cons_req = i_req.req && !i_tx_reset;
  assign copy_rd = copy_active_r && !copy_reads_done_r && (!cons_req || copy_force);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      ready[bank] = !i_tx_reset && !copy_hold && !((i_host_en || copy_s2_r) && (shadow == 1'(bank)));
    end
  end

  assign gnt = i_rst_n && i_req.req && ready[i_req.bank];

  always_comb begin
    copy_active_nxt = copy_active_r;
    copy_reads_done_nxt = copy_reads_done_r;
    copy_row_nxt = copy_row_r;
    slot_wait_nxt = slot_wait_r;

    if (i_copy_start) begin
      copy_active_nxt = 1'b1;
      copy_reads_done_nxt = 1'b0;
      copy_row_nxt = '0;
      slot_wait_nxt = SLOT_WAIT_W'(SLOT_WAIT_MAX);
    end else if (copy_active_r) begin
      if (copy_rd) begin
        slot_wait_nxt = '0;
        copy_row_nxt  = copy_row_r + 1'b1;
        if (copy_row_r == TX_SID_W'(ROWS - 1)) begin
          copy_reads_done_nxt = 1'b1;
        end
      end else if (!copy_reads_done_r && !copy_force) begin
        slot_wait_nxt = slot_wait_r + 1'b1;
      end

      if (copy_s2_r && (copy_row_s2_r == TX_SID_W'(ROWS - 1))) begin
        copy_active_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_active_r <= 1'b0;
      copy_reads_done_r <= 1'b0;
      copy_row_r <= '0;
      slot_wait_r <= '0;
    end else begin
      copy_active_r <= copy_active_nxt;
      copy_reads_done_r <= copy_reads_done_nxt;
      copy_row_r <= copy_row_nxt;
      slot_wait_r <= slot_wait_nxt;
    end
  end

  // The copy counts as done in the cycle of its last write, because a host
  // access can follow it on the next cycle.
  assign o_copy_busy = copy_active_r && !(copy_s2_r && (copy_row_s2_r == TX_SID_W'(ROWS - 1)));

  // BANK CONTROL
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      cons_hit[bank] = gnt && (i_req.bank == 1'(bank));
      copy_rd_hit[bank] = copy_rd && (i_active == 1'(bank));
      copy_wr_hit[bank] = copy_s2_r && (shadow == 1'(bank));
      host_hit[bank] = i_host_en && (shadow == 1'(bank));

      for (int lane = 0; lane < LANES; lane++) begin
        lane_en[bank][lane] = cons_hit[bank] || copy_rd_hit[bank] || copy_wr_hit[bank] ||
            (host_hit[bank] && (i_host_lane == LANE_W'(lane)));
      end

      bank_we[bank] = copy_wr_hit[bank] || (host_hit[bank] && i_host_we);

      if (cons_hit[bank]) begin
        bank_addr[bank] = i_req.row;
      end else if (copy_rd_hit[bank]) begin
        bank_addr[bank] = copy_row_r;
      end else if (copy_wr_hit[bank]) begin
        bank_addr[bank] = copy_row_s2_r;
      end else begin
        bank_addr[bank] = i_host_row;
      end

      if (copy_wr_hit[bank]) begin
        bank_wdata[bank] = rdata_s2_r;
      end else begin
        bank_wdata[bank] = {LANES{i_host_wdata}};
      end
    end
  end

  // BANK LANES
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      vt_ram_1p #(
          .WIDTH(32),
          .DEPTH(ROWS)
      ) u_lane (
          .i_clk  (i_clk),
          .i_en   (lane_en[bank][lane]),
          .i_we   (bank_we[bank]),
          .i_addr (bank_addr[bank]),
          .i_wdata(bank_wdata[bank][32*lane+:32]),
          .o_rdata(bank_rdata[bank][32*lane+:32])
      );
    end
  end

  // READ PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cons_s1_r   <= 1'b0;
      copy_s1_r   <= 1'b0;
      rvalid_s2_r <= 1'b0;
      copy_s2_r   <= 1'b0;
    end else begin
      cons_s1_r   <= gnt;
      copy_s1_r   <= copy_rd;
      rvalid_s2_r <= cons_s1_r;
      copy_s2_r   <= copy_s1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cons_bank_s1_r <= i_req.bank;
    rd_bank_s1_r <= copy_rd ? i_active : i_req.bank;
    copy_row_s1_r <= copy_row_r;
    host_bank_s1_r <= shadow;
    host_lane_s1_r <= i_host_lane;
    bank_s2_r <= cons_bank_s1_r;
    copy_row_s2_r <= copy_row_s1_r;
    if (cons_s1_r || copy_s1_r) begin
      rdata_s2_r <= bank_rdata[rd_bank_s1_r];
    end
  end

  assign o_rsp.ready  = ready;
  assign o_rsp.rvalid = rvalid_s2_r;
  assign o_rsp.bank   = bank_s2_r;
  assign o_rsp.rdata  = rdata_s2_r;
  assign o_host_rdata = bank_rdata[host_bank_s1_r][32*host_lane_s1_r+:32];

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int COPY_CYCLES_MAX = ROWS * (SLOT_WAIT_MAX + 1) + TBL_RD_LAT + 1;

  int copy_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !copy_active_r) begin
      copy_cycles <= 0;
    end else begin
      copy_cycles <= copy_cycles + 1;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {cons_hit[bank], copy_rd_hit[bank], copy_wr_hit[bank], host_hit[bank]}
    ))
    else $error("vt_regs_tbl: two accesses on one bank");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_host_en && copy_active_r))
  else $error("vt_regs_tbl: host access during the bank copy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_copy_start && copy_active_r))
  else $error("vt_regs_tbl: copy started twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt |-> ##TBL_RD_LAT o_rsp.rvalid)
  else $error("vt_regs_tbl: read data not on time");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n |-> (gnt == (i_req.req && o_rsp.ready[i_req.bank])))
  else $error("vt_regs_tbl: grant differs from request and ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt |-> !copy_rd)
  else $error("vt_regs_tbl: consumer and copy read in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_reset |-> (o_rsp.ready == '0))
  else $error("vt_regs_tbl: ready while the transmit path is in reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_active_r && cons_req && !gnt |=> !(cons_req && !gnt))
  else $error("vt_regs_tbl: consumer waited two cycles during the copy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_cycles <= COPY_CYCLES_MAX)
  else $error("vt_regs_tbl: bank copy overran its bound");
`endif

endmodule
