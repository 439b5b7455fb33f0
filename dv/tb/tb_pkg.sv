// Testbench classes of the engine: bus driver, model, monitors, channel, scoreboard and tests.
package tb_pkg;
  `include "tb_types.svh"
  `include "tb_types_sched.svh"
  `include "tb_report.svh"
  `include "tb_tod.svh"
  `include "tb_axil.svh"
  `include "tb_regs.svh"
  typedef class tb_an_model;
  typedef class tb_an_checkpoint;
  `include "tb_sched_gen.svh"
  `include "tb_model.svh"
  `include "tb_model_an.svh"
  `include "tb_model_cap.svh"
  `include "tb_wire.svh"
  `include "tb_scoreboard.svh"
  `include "tb_sched_rec.svh"
  `include "tb_seq_checker.svh"
  `include "tb_env.svh"
  `include "tb_cfg_rand.svh"
  typedef class tb_tests_an;
  typedef class tb_tests_mix;
  typedef class tb_tests_rx;
  typedef class tb_tests_release;
  typedef class tb_tests_l4;
  typedef class tb_tests_visit;
  typedef class tb_tests_hold;
  `include "tb_tests_cap.svh"
  `include "tb_tests.svh"
  `include "tb_tests_an.svh"
  `include "tb_tests_mix.svh"
  `include "tb_tests_rx.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_release.svh"
  `include "tb_tests_l4.svh"
  `include "tb_tests_visit.svh"
  `include "tb_tests_hold.svh"
endpackage
