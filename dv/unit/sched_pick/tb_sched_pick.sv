// The scheduler's wrap test with stream 0 started one column off its frame grid.
module tb_sched_pick;

  // With stream 0 keyed at 8 + 84k beside a rate and a stepped stream, the
  // stream runs with one free slot, which the pick must refill between its
  // releases to keep one release every two cycles.
  tb_sched #(
      .TEST          ("wrap"),
      .WRAP_START_KEY(8)
  ) u_tb ();

endmodule
