// Types shared by the absolute-time key engine.
package vt_sched_abs_pkg;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_ABSOLUTE,
    KIND_TIMED
  } kind_e;

  typedef enum logic [3:0] {
    KEY_IDLE,
    KEY_WAIT,     // regenerated from the committed state at the next refresh
    KEY_INIT,     // load START
    KEY_ADVANCE,  // add ABS_PERIOD
    KEY_CONVERT,
    KEY_FAR,      // more than 4,096 ns ahead, converted again at the next scan
    KEY_RETRY,    // a far key converted again
    KEY_SKIP,     // indices to skip, waiting for a search unit
    KEY_READY,    // the schedule-time key is placed
    KEY_LOADED,   // START loaded for frame 0 of a timed start
    KEY_DONE      // no key before STOP is left
  } key_state_e;

endpackage
