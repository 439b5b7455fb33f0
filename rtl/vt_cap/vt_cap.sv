// Capture unit: received frames into a 64 KiB ring with pre and post trigger.
module vt_cap
  import vt_pkg::*;
  import vt_cap_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,                   // whole block, configuration registers
    input  logic         i_path_rst_n,              // receive path
    input  rx_word_t     i_word,
    input  logic         i_rec_valid [STAT_LANES],
    input  rx_rec_t      i_rec       [STAT_LANES],
    input  seq_verdict_t i_verdict,
    input  logic         i_range_err,
    input  win_req_t     i_win_req,
    output win_rsp_t     o_win_rsp
);

  // CONTROL
  logic                       arm;
  logic                       stop;
  logic                       trigger;
  cap_cfg_t                   cfg;
  cap_stat_t                  stat;
  logic                       run;
  logic      [     TAG_W-1:0] tag;
  logic                       restart;
  logic      [  CREDIT_W-1:0] credits;
  logic      [   ALLOC_W-1:0] alloc;

  // RING ACCESS
  logic                       col_we    [COL_N];
  logic      [RING_COL_W-1:0] col_addr  [COL_N];
  logic      [     COL_W-1:0] col_data  [COL_N];
  logic                       hdr_valid;
  logic      [RING_COL_W-1:0] hdr_pos;
  logic      [     HDR_W-1:0] hdr_data;
  logic                       hdr_grant;
  logic                       rd_req;
  logic      [          15:2] rd_addr;
  logic                       rd_grant;
  logic                       rd_valid;
  logic      [          31:0] rd_data;

  // FRAMES AWAITING THEIR RECORD
  localparam int ENTRY_DEPTH = 16;

  logic                                     front_entry_valid;
  cap_entries_t                             front_entry;
  logic                                     entry_ready;
  logic                                     entry_valid;
  cap_entries_t                             entry;
  logic                                     entry_pop;
  logic         [$clog2(ENTRY_DEPTH+1)-1:0] entry_count;

  vt_cap_regs u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_path_rst_n(i_path_rst_n),
      .i_win_req   (i_win_req),
      .o_win_rsp   (o_win_rsp),
      .o_arm       (arm),
      .o_stop      (stop),
      .o_trigger   (trigger),
      .o_cfg       (cfg),
      .i_stat      (stat),
      .o_rd_valid  (rd_req),
      .o_rd_addr   (rd_addr),
      .i_rd_grant  (rd_grant),
      .i_rd_valid  (rd_valid),
      .i_rd_data   (rd_data)
  );

  vt_cap_front u_front (
      .i_clk        (i_clk),
      .i_rst_n      (i_path_rst_n),
      .i_word       (i_word),
      .i_run        (run),
      .i_tag        (tag),
      .i_restart    (restart),
      .i_cfg        (cfg),
      .i_credits    (credits),
      .o_alloc      (alloc),
      .o_col_we     (col_we),
      .o_col_addr   (col_addr),
      .o_col_data   (col_data),
      .o_entry_valid(front_entry_valid),
      .o_entry      (front_entry)
  );

  vt_fifo #(
      .WIDTH($bits(cap_entries_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .i_clk  (i_clk),
      .i_rst_n(i_path_rst_n),
      .i_valid(front_entry_valid),
      .o_ready(entry_ready),
      .i_data (front_entry),
      .o_valid(entry_valid),
      .i_ready(entry_pop),
      .o_data (entry),
      .o_count(entry_count)
  );

  vt_cap_rec u_rec (
      .i_clk        (i_clk),
      .i_rst_n      (i_path_rst_n),
      .i_arm        (arm),
      .i_stop       (stop),
      .i_trigger    (trigger),
      .i_cfg        (cfg),
      .i_rec_valid  (i_rec_valid),
      .i_rec        (i_rec),
      .i_verdict    (i_verdict),
      .i_range_err  (i_range_err),
      .i_entry_valid(entry_valid),
      .i_entry      (entry),
      .o_entry_pop  (entry_pop),
      .i_alloc      (alloc),
      .o_credits    (credits),
      .o_run        (run),
      .o_tag        (tag),
      .o_restart    (restart),
      .o_hdr_valid  (hdr_valid),
      .o_hdr_pos    (hdr_pos),
      .o_hdr_data   (hdr_data),
      .i_hdr_grant  (hdr_grant),
      .o_stat       (stat)
  );

  vt_cap_ring u_ring (
      .i_clk      (i_clk),
      .i_rst_n    (i_path_rst_n),
      .i_col_we   (col_we),
      .i_col_addr (col_addr),
      .i_col_data (col_data),
      .i_hdr_valid(hdr_valid),
      .i_hdr_pos  (hdr_pos),
      .i_hdr_data (hdr_data),
      .o_hdr_grant(hdr_grant),
      .i_rd_valid (rd_req),
      .i_rd_addr  (rd_addr),
      .o_rd_grant (rd_grant),
      .o_rd_valid (rd_valid),
      .o_rd_data  (rd_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_path_rst_n) front_entry_valid |-> entry_ready)
  else $error("vt_cap: front-end frame queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_path_rst_n) entry_count < ($clog2(
      ENTRY_DEPTH + 1
  ))'(ENTRY_DEPTH))
  else $error("vt_cap: front-end frame queue full");
  // An ARM drops the headers of the run before it, granted or not.
  assert property (@(posedge i_clk) disable iff (!i_path_rst_n) hdr_valid && !hdr_grant && !arm |=> hdr_valid)
  else $error("vt_cap: header request dropped before its grant");
`endif

endmodule
