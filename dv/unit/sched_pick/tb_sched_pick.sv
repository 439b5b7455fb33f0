// The scheduler's pick cases: the wrap test off the frame grid and streams sharing the port at line rate.
module tb_sched_pick;

  // With stream 0 keyed at 8 + 84k beside a rate and a stepped stream, the
  // stream runs with one free slot, which the pick must refill between its
  // releases to keep one release every two cycles. The shared case gives
  // several streams a free slot at once.
  tb_sched #(
      .TEST          ("pick"),
      .WRAP_START_KEY(8)
  ) u_tb ();

endmodule
