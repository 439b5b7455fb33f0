// Table sweep that reads every generator row of the active bank in turn, one
// full-rate pass after a reset, a commit or a SET or STEP, and then every
// other cycle without end.
module vt_sched_sweep
  import vt_pkg::*;
#(
    parameter int VISIT_LAT = 10  // cycles from a grant to the result of its visit
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_restart,
    input  logic                    i_wait,        // visits take no effect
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

  logic                  refresh_r;  // full-rate pass running
  logic                  fill_r;
  logic                  pace_r;
  logic [  TX_SID_W-1:0] row_r;
  logic [  TX_SID_W-1:0] mark_r;  // first row whose visit has not taken effect
  logic [  TX_SID_W-1:0] left_r;  // rows of the pass still to read, less one
  logic [ VISIT_LAT-1:0] flight_r;  // reads whose visit is under way, newest first
  logic                  taken;
  logic                  pass_end;
  logic [TBL_RD_LAT-1:0] track_valid_r;
  logic [TBL_RD_LAT-1:0] track_end_r;
  logic [  TX_SID_W-1:0] track_row_r                                               [TBL_RD_LAT];

  // REQUEST
  // The bank copy after a commit takes idle cycles of this port, so the
  // timing pass leaves every other cycle free for it.
  assign o_tbl_req.req  = refresh_r || pace_r;
  assign o_tbl_req.row  = row_r;
  assign o_tbl_req.bank = 1'b0;
  assign taken          = o_tbl_req.req && i_ready[o_tbl_req.bank];
  assign pass_end       = taken && refresh_r && (left_r == '0) && !i_restart;

  // PASS
  // Rows are read in order from the mark, which moves on as each visit takes
  // effect, VISIT_LAT cycles after its read. A commit or a SET or STEP drops
  // the visits still under way, so its pass begins at the mark and no row
  // waits longer for its visit than in the pass before. While a SET or STEP
  // waits, visits place no frame 0, and the mark stays where it was. A wait
  // always ends with a restart. The read granted in the cycle of a restart is
  // good, but it is out of order and is read again in the new pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_r     <= 1'b1;
      pace_r        <= 1'b0;
      row_r         <= '0;
      mark_r        <= '0;
      left_r        <= LAST_ROW;
      flight_r      <= '0;
      track_valid_r <= '0;
      track_end_r   <= '0;
    end else begin
      pace_r <= !pace_r;
      if (i_restart) begin
        refresh_r <= 1'b1;
        row_r     <= mark_r;
        left_r    <= LAST_ROW;
        flight_r  <= '0;
      end else begin
        if (taken) begin
          if (pass_end) begin
            refresh_r <= 1'b0;
          end
          if (refresh_r) begin
            left_r <= left_r - 1'b1;
          end
          row_r <= row_r + 1'b1;
        end
        if (flight_r[VISIT_LAT-1] && !i_wait) begin
          mark_r <= mark_r + 1'b1;
        end
        flight_r <= {flight_r[VISIT_LAT-2:0], taken};
      end
      track_valid_r <= {track_valid_r[TBL_RD_LAT-2:0], taken};
      track_end_r   <= {track_end_r[TBL_RD_LAT-2:0], pass_end};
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
  // The first pass after a reset begins at row 0. A restart inside it starts
  // a new pass over every row, so the fill ends with the response of the last
  // read of whichever pass completes first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= 1'b1;
    end else if (o_rsp_valid && track_end_r[TBL_RD_LAT-1]) begin
      fill_r <= 1'b0;
    end
  end

  assign o_fill = fill_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid == track_valid_r[TBL_RD_LAT-1])
  else $error("vt_sched_sweep: table read data out of step with the grant");

  // Rows read in the pass and rows responded since the reset
  logic [TX_STREAMS-1:0] pass_seen_r;
  logic [TX_STREAMS-1:0] fill_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_seen_r <= '0;
      fill_seen_r <= '0;
    end else begin
      if (i_restart || pass_end) begin
        pass_seen_r <= '0;
      end else if (taken && refresh_r) begin
        pass_seen_r[row_r] <= 1'b1;
      end
      if (o_rsp_valid) begin
        fill_seen_r[o_rsp_row] <= 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_end |-> (pass_seen_r | (TX_STREAMS'(1) << row_r)) == '1)
  else $error("vt_sched_sweep: pass ended without reading every row");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_r && o_rsp_valid && track_end_r[TBL_RD_LAT-1] |->
      (fill_seen_r | (TX_STREAMS'(1) << o_rsp_row)) == '1)
  else $error("vt_sched_sweep: first pass ended before every row was read since the reset");

  // Rows whose visit was dropped by a restart or came during a wait must lie
  // between the mark and the furthest row read past it, so that the next pass
  // reads them all first.
  logic        [TX_STREAMS-1:0] owed_r;
  logic        [TX_STREAMS-1:0] owed_nxt;
  logic        [  TX_SID_W-1:0] visit_row_r                                         [VISIT_LAT];
  logic        [ VISIT_LAT-1:0] visit_valid_r;
  logic                         wait_r;
  logic                         waited_r;  // a wait since the restart
  int unsigned                  since_restart_r;
  int unsigned                  ahead_r;  // rows from the mark to the sweep
  int unsigned                  reach_r;  // rows from the mark to the furthest read
  int unsigned                  reach_nxt;
  int unsigned                  gap_r;  // reach at the restart
  logic                         advance;

  assign advance = !i_restart && flight_r[VISIT_LAT-1] && !i_wait;

  always_comb begin
    owed_nxt = owed_r;
    if (visit_valid_r[VISIT_LAT-1] && (i_wait || i_restart)) begin
      owed_nxt[visit_row_r[VISIT_LAT-1]] = 1'b1;
    end
    if (i_restart) begin
      for (int age = 0; age < VISIT_LAT - 1; age++) begin
        if (visit_valid_r[age]) begin
          owed_nxt[visit_row_r[age]] = 1'b1;
        end
      end
    end
    if (taken) begin
      owed_nxt[row_r] = 1'b0;
    end

    reach_nxt = reach_r;
    if (taken && (reach_nxt < ahead_r + 1)) begin
      reach_nxt = ahead_r + 1;
    end
    if (reach_nxt > TX_STREAMS) begin
      reach_nxt = TX_STREAMS;
    end
    if (advance) begin
      reach_nxt = reach_nxt - 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r          <= '0;
      visit_valid_r   <= '0;
      wait_r          <= 1'b0;
      waited_r        <= 1'b0;
      since_restart_r <= 0;
      ahead_r         <= 0;
      reach_r         <= 0;
      gap_r           <= 0;
    end else begin
      owed_r        <= owed_nxt;
      visit_valid_r <= {visit_valid_r[VISIT_LAT-2:0], taken};
      wait_r        <= i_wait;
      reach_r       <= reach_nxt;
      if (i_restart) begin
        waited_r        <= i_wait;
        since_restart_r <= 0;
        ahead_r         <= 0;
        gap_r           <= reach_r;
      end else begin
        waited_r <= waited_r || i_wait;
        if (taken && (since_restart_r < TX_STREAMS)) begin
          since_restart_r <= since_restart_r + 1;
        end
        ahead_r <= ahead_r + (taken ? 1 : 0) - (advance ? 1 : 0);
      end
    end
    visit_row_r[0] <= row_r;
    for (int age = 1; age < VISIT_LAT; age++) begin
      visit_row_r[age] <= visit_row_r[age-1];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !waited_r && (since_restart_r >= gap_r) |-> owed_r == '0)
  else $error("vt_sched_sweep: a dropped visit not read again before the rest of the pass");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      TX_SID_W'(row_r - mark_r) == TX_SID_W'(ahead_r))
  else $error("vt_sched_sweep: mark out of step with the reads");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !waited_r |-> ahead_r <= VISIT_LAT)
  else $error("vt_sched_sweep: more visits under way than the visit latency allows");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r && !i_wait |-> i_restart)
  else $error("vt_sched_sweep: wait ended without a restart");
`endif

endmodule
