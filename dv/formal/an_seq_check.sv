// Formal harness of the sequence analyzer: records of one stream back to back end as one at a time.
module an_seq_check
  import vt_pkg::*;
  import vt_an_pkg::*;
#(
    parameter int RECORDS = 2
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [SEQ_W-1:0]                i_first_seq,
    input logic [RECORDS-1:0][SEQ_W-1:0]   i_seq
);

  localparam int FIRST = 2;  // cycle of the first record after the reset
  localparam int GAP = AN_WB + 1;  // spacing that leaves nothing to forward
  localparam int LAST = FIRST + (RECORDS - 1) * GAP + AN_WB + 2;  // both copies settled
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

  logic [SEQ_W-1:0] first_seq_r;
  logic [RECORDS-1:0][SEQ_W-1:0] seq_r;

  always_ff @(posedge i_clk) begin
    first_seq_r <= i_first_seq;
    seq_r       <= i_seq;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
      assume (i_first_seq == first_seq_r);
      assume (i_seq == seq_r);
    end
  end

  // RECORDS
  // The burst copy takes the records in consecutive cycles, the spaced copy
  // GAP cycles apart.
  logic    burst_valid;
  logic    spaced_valid;
  rx_rec_t burst_rec;
  rx_rec_t spaced_rec;
  an_cfg_t cfg;

  always_comb begin
    int burst_index;
    int spaced_index;

    burst_index  = int'(cycle_r) - FIRST;
    spaced_index = (int'(cycle_r) - FIRST) / GAP;
    burst_valid  = (burst_index >= 0) && (burst_index < RECORDS);
    spaced_valid = (int'(cycle_r) >= FIRST) && ((int'(cycle_r) - FIRST) % GAP == 0) &&
        (spaced_index < RECORDS);

    burst_rec = '0;
    burst_rec.sig_ok = 1'b1;
    burst_rec.seq = burst_valid ? seq_r[burst_index] : '0;
    spaced_rec = '0;
    spaced_rec.sig_ok = 1'b1;
    spaced_rec.seq = spaced_valid ? seq_r[spaced_index] : '0;

    cfg = '0;
    cfg.first_seq = first_seq_r;
  end

  seq_verdict_t burst_verdict;
  seq_verdict_t spaced_verdict;

  vt_seq_an u_burst (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (burst_valid),
      .i_rec        (burst_rec),
      .i_cfg        (cfg),
      .i_state_clear(1'b0),
      .i_cnt_clear  (1'b0),
      .i_snapshot   (1'b0),
      .i_win_req    ('0),
      .o_win_rsp    (),
      .o_verdict    (burst_verdict)
  );

  vt_seq_an u_spaced (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (spaced_valid),
      .i_rec        (spaced_rec),
      .i_cfg        (cfg),
      .i_state_clear(1'b0),
      .i_cnt_clear  (1'b0),
      .i_snapshot   (1'b0),
      .i_win_req    ('0),
      .o_win_rsp    (),
      .o_verdict    (spaced_verdict)
  );

  // VERDICTS IN ORDER
  seq_verdict_t burst_seen_r [RECORDS];
  logic [2:0]   burst_count_r;
  logic [2:0]   spaced_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_count_r  <= '0;
      spaced_count_r <= '0;
    end else begin
      if (burst_verdict.valid) begin
        burst_seen_r[burst_count_r] <= burst_verdict;
        burst_count_r <= burst_count_r + 1'b1;
      end
      if (spaced_verdict.valid) begin
        spaced_count_r <= spaced_count_r + 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // the same verdict for each record
      if (spaced_verdict.valid && (spaced_count_r == burst_count_r)) begin
        assert (burst_verdict.valid && (spaced_verdict == burst_verdict));
      end
      if (spaced_verdict.valid && (spaced_count_r != burst_count_r)) begin
        assert (spaced_count_r < burst_count_r);
        assert (spaced_verdict == burst_seen_r[spaced_count_r]);
      end

      // every record gives one verdict and one update, and both copies end alike
      if (int'(cycle_r) == LAST) begin
        assert ((int'(burst_count_r) == RECORDS) && (int'(spaced_count_r) == RECORDS));
        assert (u_burst.u_pipe.u_state.o_state_valid == u_spaced.u_pipe.u_state.o_state_valid);
        assert (u_burst.u_pipe.u_state.u_ram.g_flops.mem[0] ==
                u_spaced.u_pipe.u_state.u_ram.g_flops.mem[0]);
      end
    end
  end

endmodule
