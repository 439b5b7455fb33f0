// Table sweep that reads every generator row of the active bank in turn, at
// full rate after a reset or a commit and then every other cycle without end.
module vt_sched_sweep
  import vt_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_restart,
    output tbl_req_t                o_tbl_req,
    input  logic     [         1:0] i_ready,       // by bank
    input  logic                    i_rvalid,
    output logic                    o_rsp_valid,
    output logic     [TX_SID_W-1:0] o_rsp_row,
    output logic                    o_next_valid,
    output logic     [TX_SID_W-1:0] o_next_row,
    output logic                    o_fill         // first pass after a reset not yet back
);

  localparam logic [TX_SID_W-1:0] LAST_ROW = TX_SID_W'(TX_STREAMS - 1);

  logic                  refresh_r;  // first pass after a reset or a commit
  logic                  fill_r;
  logic                  pace_r;
  logic [  TX_SID_W-1:0] row_r;
  logic                  taken;
  logic [TBL_RD_LAT-1:0] track_valid_r;
  logic [  TX_SID_W-1:0] track_row_r                                        [TBL_RD_LAT];

  // REQUEST
  // The bank copy after a commit takes idle cycles of this port, so the
  // timing pass leaves every other cycle free for it.
  assign o_tbl_req.req  = refresh_r || pace_r;
  assign o_tbl_req.row  = row_r;
  assign o_tbl_req.bank = 1'b0;
  assign taken          = o_tbl_req.req && i_ready[o_tbl_req.bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_r     <= 1'b1;
      pace_r        <= 1'b0;
      row_r         <= '0;
      track_valid_r <= '0;
    end else begin
      pace_r <= !pace_r;
      if (i_restart) begin
        refresh_r <= 1'b1;
        row_r     <= '0;
      end else if (taken) begin
        if (row_r == LAST_ROW) begin
          refresh_r <= 1'b0;
        end
        row_r <= row_r + 1'b1;
      end
      track_valid_r <= {track_valid_r[TBL_RD_LAT-2:0], taken};
    end
  end

  // READ DATA TRACKING
  always_ff @(posedge i_clk) begin
    track_row_r[0] <= row_r;
    for (int stage = 1; stage < TBL_RD_LAT; stage++) begin
      track_row_r[stage] <= track_row_r[stage-1];
    end
  end

  assign o_rsp_valid = i_rst_n && i_rvalid && track_valid_r[TBL_RD_LAT-1];
  assign o_rsp_row = track_row_r[TBL_RD_LAT-1];

  // Row of the next cycle's response, for reads that must be issued ahead
  assign o_next_valid = i_rst_n && track_valid_r[TBL_RD_LAT-2];
  assign o_next_row = track_row_r[TBL_RD_LAT-2];

  // FIRST PASS
  // A restart inside the first pass begins again at row 0, so the pass ends
  // with the response of the last row in either case.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= 1'b1;
    end else if (o_rsp_valid && (o_rsp_row == LAST_ROW)) begin
      fill_r <= 1'b0;
    end
  end

  assign o_fill = fill_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid == track_valid_r[TBL_RD_LAT-1])
  else $error("vt_sched_sweep: table read data out of step with the grant");
`endif

endmodule
