// The scheduler's reload cases: 255 absolute-time streams reloaded beside a fixed-gap stream.
module tb_sched_reload;

  tb_sched #(.TEST("reload_other")) u_tb ();

endmodule
