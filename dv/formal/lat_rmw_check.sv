// Formal harness of the latency unit: records of one stream back to back end as one at a time.
module lat_rmw_check
  import vt_pkg::*;
  import vt_an_pkg::*;
  import vt_lat_pkg::*;
#(
    parameter int RECORDS = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input an_edges_t               i_edges,
    input logic      [RECORDS-1:0] i_sig_ok,
    input rx_ts_t    [RECORDS-1:0] i_rx_ts,
    input ts_t       [RECORDS-1:0] i_tx_ts
);

  localparam int FIRST = 2;  // cycle of the first record after the reset
  localparam int GAP = WB + 1;  // spacing that leaves nothing to forward
  localparam int DELAY = PRE_N + WB;  // cycles from a record to its write-back
  localparam int LAST = FIRST + (RECORDS - 1) * GAP + DELAY + 2;  // both copies settled
  localparam int TIME_W = 6;

  // CYCLE COUNT
  logic started_r = 1'b0;
  logic [TIME_W-1:0] cycle_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // Stamps are free but held, and seconds differ by at most one, so that
  // both the borrow and the seconds rollover are reached.
  an_edges_t edges_r;
  logic [RECORDS-1:0] sig_ok_r;
  rx_ts_t [RECORDS-1:0] rx_ts_r;
  ts_t [RECORDS-1:0] tx_ts_r;

  always_ff @(posedge i_clk) begin
    edges_r  <= i_edges;
    sig_ok_r <= i_sig_ok;
    rx_ts_r  <= i_rx_ts;
    tx_ts_r  <= i_tx_ts;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
      assume (i_edges == edges_r);
      assume (i_sig_ok == sig_ok_r);
      assume (i_rx_ts == rx_ts_r);
      assume (i_tx_ts == tx_ts_r);
    end
    for (int index = 0; index < RECORDS; index++) begin
      assume (i_tx_ts[index].sec == i_tx_ts[0].sec);
      assume ((i_rx_ts[index].sec == i_tx_ts[0].sec) ||
              (i_rx_ts[index].sec == i_tx_ts[0].sec + 1'b1));
      assume (i_rx_ts[index].ns < NS_PER_SEC);
    end
  end

  // RECORDS
  // The burst copy takes the records in consecutive cycles, the spaced copy
  // GAP cycles apart.
  logic    burst_valid;
  logic    spaced_valid;
  rx_rec_t burst_rec;
  rx_rec_t spaced_rec;

  always_comb begin
    int burst_index;
    int spaced_index;

    burst_index = int'(cycle_r) - FIRST;
    spaced_index = (int'(cycle_r) - FIRST) / GAP;
    burst_valid = (burst_index >= 0) && (burst_index < RECORDS);
    spaced_valid = (int'(cycle_r) >= FIRST) && ((int'(cycle_r) - FIRST) % GAP == 0) &&
        (spaced_index < RECORDS);

    burst_rec = '0;
    if (burst_valid) begin
      burst_rec.sig_ok = sig_ok_r[burst_index];
      burst_rec.rx_ts  = rx_ts_r[burst_index];
      burst_rec.tx_ts  = tx_ts_r[burst_index];
    end
    spaced_rec = '0;
    if (spaced_valid) begin
      spaced_rec.sig_ok = sig_ok_r[spaced_index];
      spaced_rec.rx_ts  = rx_ts_r[spaced_index];
      spaced_rec.tx_ts  = tx_ts_r[spaced_index];
    end
  end

  vt_lat u_burst (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (burst_valid),
      .i_rec        (burst_rec),
      .i_edges      (edges_r),
      .i_state_clear(1'b0),
      .i_cnt_clear  (1'b0),
      .i_snapshot   (1'b0),
      .i_win_req    ('0),
      .o_win_rsp    (),
      .o_range_err  ()
  );

  vt_lat u_spaced (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (spaced_valid),
      .i_rec        (spaced_rec),
      .i_edges      (edges_r),
      .i_state_clear(1'b0),
      .i_cnt_clear  (1'b0),
      .i_snapshot   (1'b0),
      .i_win_req    ('0),
      .o_win_rsp    (),
      .o_range_err  ()
  );

  // RECORDS IN FLIGHT
  logic [DELAY:1] burst_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_flight_r <= '0;
    end else begin
      burst_flight_r <= {burst_flight_r[DELAY-1:1], burst_valid && burst_rec.sig_ok};
    end
  end

  lat_state_t burst_row;
  lat_state_t spaced_row;

  assign burst_row  = lat_state_t'(u_burst.u_pipe.u_state.u_ram.g_flops.mem[0]);
  assign spaced_row = lat_state_t'(u_spaced.u_pipe.u_state.u_ram.g_flops.mem[0]);

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // every record reaches write-back, one a cycle
      if (burst_flight_r[DELAY]) begin
        assert (u_burst.u_pipe.op_r[WB].track);
      end

      // both copies end alike, with every record counted once; a row that
      // no record has written holds no defined value
      if (int'(cycle_r) == LAST) begin
        assert (u_burst.u_pipe.u_state.o_state_valid == u_spaced.u_pipe.u_state.o_state_valid);
        assert (u_burst.u_pipe.u_state.o_state_valid[0] == (sig_ok_r != '0));
        if (u_burst.u_pipe.u_state.o_state_valid[0]) begin
          assert (burst_row == spaced_row);
          assert ((32'(burst_row.count_low) + 32'(burst_row.range_err)) == 32'($countones(
              sig_ok_r
          )));
        end
      end
    end
  end

endmodule
