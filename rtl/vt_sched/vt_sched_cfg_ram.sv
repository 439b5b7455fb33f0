// Stream configuration rows in two one-port banks, with the live bank of each pick source looked up ahead.
module vt_sched_cfg_ram
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,             // clears the live-bank table only
    input  logic                i_we,
    input  logic [TX_SID_W-1:0] i_waddr,
    input  cfg_t                i_wdata,
    input  logic                i_pick_try,
    input  logic [TX_SID_W-1:0] i_pick_stream,
    input  logic [         3:0] i_pick_from,
    input  logic [TX_SID_W-1:0] i_from_stream  [4],
    input  logic [         3:0] i_refill_take,
    input  logic [TX_SID_W-1:0] i_refill_stream[4],
    output cfg_t                o_rdata              // in the cycle after the pick
);

  // The read goes to the bank that holds the live row and the write to the
  // other one. The live bank of every pick source is looked up while the
  // pick settles, and the source selects among them, so that the table
  // lookup is off the path from the pick into the bank addresses. The refill
  // source is looked up for each of its slots, whose streams are registers,
  // because its own stream waits for the choice of slot. A read and
  // a write of one row in one cycle return the old row. The table takes each
  // write a cycle late, to keep the bank choice from driving every entry,
  // and a lookup of the row written in the cycle before takes the bank of
  // that write.
  localparam int ROW_W = $bits(cfg_t);

  logic [TX_STREAMS-1:0] live_r;
  logic                  live_rst_n_r;
  logic                  last_we_r;
  logic [  TX_SID_W-1:0] last_waddr_r;
  logic                  last_bank_r;
  logic [           3:0] from_bank;
  logic [           3:0] slot_bank;
  logic                  read_bank;
  logic                  write_bank;
  logic                  read_bank_r;
  logic [     ROW_W-1:0] bank_rdata   [2];

  // Live bank of one row
  function automatic logic live_bank(input logic [TX_STREAMS-1:0] live, input logic last_we,
                                     input logic [TX_SID_W-1:0] last_waddr, input logic last_bank,
                                     input logic [TX_SID_W-1:0] stream);
    return (last_we && (last_waddr == stream)) ? last_bank : live[stream];
  endfunction

  // BANK CHOICE
  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      slot_bank[slot] =
          live_bank(live_r, last_we_r, last_waddr_r, last_bank_r, i_refill_stream[slot]);
    end
    for (int source = 0; source < 4; source++) begin
      if (source == 2) begin
        // The refill stream itself comes after the choice of slot.
        from_bank[source] = ((i_refill_take & slot_bank) != '0);
      end else begin
        from_bank[source] =
            live_bank(live_r, last_we_r, last_waddr_r, last_bank_r, i_from_stream[source]);
      end
    end
    read_bank = 1'b0;
    for (int source = 0; source < 4; source++) begin
      read_bank = read_bank | (i_pick_from[source] && from_bank[source]);
    end
    write_bank = i_pick_try ? !read_bank : 1'b0;
  end

  // BANKS
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic read_here;
    logic write_here;

    assign read_here  = i_pick_try && (read_bank == 1'(bank));
    assign write_here = i_we && (write_bank == 1'(bank));

    vt_ram_1p #(
        .WIDTH(ROW_W),
        .DEPTH(TX_STREAMS)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (read_here || write_here),
        .i_we   (write_here),
        .i_addr (write_here ? i_waddr : i_pick_stream),
        .i_wdata(i_wdata),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign o_rdata = cfg_t'(bank_rdata[read_bank_r]);

  // LIVE-BANK TABLE
  // Reset a cycle late, through a register of its own, to keep the reset
  // input off its entries. A row never written reads bank 0.
  always_ff @(posedge i_clk) begin
    live_rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!live_rst_n_r) begin
      live_r <= '0;
    end else if (last_we_r) begin
      live_r[last_waddr_r] <= last_bank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_bank_r <= 1'b0;
      last_we_r   <= 1'b0;
    end else begin
      last_we_r <= i_we;
      if (i_pick_try) begin
        read_bank_r <= read_bank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    last_waddr_r <= i_waddr;
    last_bank_r  <= write_bank;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) !$isunknown({i_we, i_pick_try}))
  else $error("vt_sched_cfg_ram: unknown enable");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(i_pick_from))
  else $error("vt_sched_cfg_ram: pick from no source or from two");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_try && i_pick_from[2] |-> $onehot(
      i_refill_take
  ))
  else $error("vt_sched_cfg_ram: refill pick without one slot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_try |-> (read_bank == live_bank(
      live_r, last_we_r, last_waddr_r, last_bank_r, i_pick_stream
  )))
  else $error("vt_sched_cfg_ram: live bank of the pick source differs from the picked stream's");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(g_bank[0].read_here && g_bank[0].write_here) &&
      !(g_bank[1].read_here && g_bank[1].write_here))
  else $error("vt_sched_cfg_ram: read and write on one bank");
`endif

endmodule
