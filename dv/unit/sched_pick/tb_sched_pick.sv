// The scheduler's wrap test with stream 0 started one column off its frame grid.
module tb_sched_pick;

  // With stream 0 keyed at 8 + 84k beside a rate and a stepped stream, the
  // pick's refill of its second slot meets the stream's next release and is
  // dropped, so the stream settles at one release every four cycles and its
  // lead at release falls below the lookahead.
  tb_sched #(
      .TEST          ("wrap"),
      .WRAP_START_KEY(8)
  ) u_tb ();

endmodule
