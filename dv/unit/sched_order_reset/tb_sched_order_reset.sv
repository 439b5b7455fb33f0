// The scheduler's start written after a transmit reset with a commit behind it.
module tb_sched_order_reset;

  tb_sched #(.TEST("order_reset")) u_tb ();

endmodule
