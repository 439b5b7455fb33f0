
  // MUTANT STATISTICS
  // Fed with the same inputs and reset as this copy.
  win_rsp_t mutant_win_rsp;

  vt_pstat_mutant u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tx_evt      (i_tx_evt),
      .i_tx_nofit    (i_tx_nofit),
      .i_tx_csum_skip(i_tx_csum_skip),
      .i_stat_valid  (i_stat_valid),
      .i_stat_rec    (i_stat_rec),
      .i_sec_tick    (i_sec_tick),
      .i_snapshot    (i_snapshot),
      .i_clear       (i_clear),
      .i_win_req     (i_win_req),
      .o_win_rsp     (mutant_win_rsp)
  );

  // COUNTER STATE
  // Each counter packed as {high, carry, low}, in the order live, checksum
  // skip, second, bins.
  localparam int PROOF_COUNTERS = LIVE_N + 1 + RATE_N + HIST_N;

  logic [64:0] counter_state       [PROOF_COUNTERS];
  logic [64:0] mutant_counter_state[PROOF_COUNTERS];

  for (genvar index = 0; index < LIVE_N; index++) begin : g_live_state
    assign counter_state[index] = {
      g_live[index].u_counter.high_r, g_live[index].u_counter.carry_r, g_live[index].u_counter.low_r
    };
    assign mutant_counter_state[index] = {
      u_mutant.g_live[index].u_counter.high_r,
      u_mutant.g_live[index].u_counter.carry_r,
      u_mutant.g_live[index].u_counter.low_r
    };
  end

  assign counter_state[LIVE_N] = {u_csum_skip.high_r, u_csum_skip.carry_r, u_csum_skip.low_r};
  assign mutant_counter_state[LIVE_N] = {
    u_mutant.u_csum_skip.high_r, u_mutant.u_csum_skip.carry_r, u_mutant.u_csum_skip.low_r
  };

  for (genvar rate = 0; rate < RATE_N; rate++) begin : g_rate_state
    assign counter_state[LIVE_N+1+rate] = {
      g_rate[rate].u_counter.high_r, g_rate[rate].u_counter.carry_r, g_rate[rate].u_counter.low_r
    };
    assign mutant_counter_state[LIVE_N+1+rate] = {
      u_mutant.g_rate[rate].u_counter.high_r,
      u_mutant.g_rate[rate].u_counter.carry_r,
      u_mutant.g_rate[rate].u_counter.low_r
    };
  end

  for (genvar bin = 0; bin < HIST_N; bin++) begin : g_bin_state
    assign counter_state[LIVE_N+1+RATE_N+bin] = {
      u_hist.g_bin[bin].u_counter.high_r,
      u_hist.g_bin[bin].u_counter.carry_r,
      u_hist.g_bin[bin].u_counter.low_r
    };
    assign mutant_counter_state[LIVE_N+1+RATE_N+bin] = {
      u_mutant.u_hist.g_bin[bin].u_counter.high_r,
      u_mutant.u_hist.g_bin[bin].u_counter.carry_r,
      u_mutant.u_hist.g_bin[bin].u_counter.low_r
    };
  end

  // CHECKS
  // In the first cycle after a reset the mutant holds clear_r high, and every
  // counter, increment and last-second value is still zero. From the next
  // cycle on both copies hold the same state.
  reg proof_started = 1'b0;
  reg after_reset_r = 1'b0;

  always @(posedge i_clk) begin
    proof_started <= 1'b1;
    after_reset_r <= !i_rst_n;
  end

  always @* begin
    if (!proof_started) assume (!i_rst_n);
  end

  always @* begin
    if (proof_started) begin
      assert (mutant_win_rsp == o_win_rsp);

      if (after_reset_r) assert (!clear_r && u_mutant.clear_r);
      else assert (clear_r == u_mutant.clear_r);
      assert ({snapshot_r, tick_r, csum_skip_r} ==
              {u_mutant.snapshot_r, u_mutant.tick_r, u_mutant.csum_skip_r});
      assert ({busy_r, ack_r, err_r, rdata_r} ==
              {u_mutant.busy_r, u_mutant.ack_r, u_mutant.err_r, u_mutant.rdata_r});
      assert (csum_skip_snap_r == u_mutant.csum_skip_snap_r);
      for (int index = 0; index < LIVE_N; index++) assert (inc_r[index] == u_mutant.inc_r[index]);
      for (int index = 0; index < HIST_N; index++) begin
        assert (u_hist.inc_r[index] == u_mutant.u_hist.inc_r[index]);
        assert (hist_snap[index] == u_mutant.hist_snap[index]);
      end
      for (int index = 0; index < CNT_N; index++) assert (snap_r[index] == u_mutant.snap_r[index]);
      for (int rate = 0; rate < RATE_N; rate++) assert (last_sec_r[rate] == u_mutant.last_sec_r[rate]);
      for (int index = 0; index < PROOF_COUNTERS; index++) begin
        assert (counter_state[index] == mutant_counter_state[index]);
      end

      if (after_reset_r) begin
        assert ({tick_r, csum_skip_r} == 2'b00);
        for (int index = 0; index < LIVE_N; index++) assert (inc_r[index] == '0);
        for (int index = 0; index < HIST_N; index++) assert (u_hist.inc_r[index] == '0);
        for (int rate = 0; rate < RATE_N; rate++) assert (last_sec_r[rate] == '0);
        for (int index = 0; index < PROOF_COUNTERS; index++) assert (counter_state[index] == '0);
      end
    end
  end
