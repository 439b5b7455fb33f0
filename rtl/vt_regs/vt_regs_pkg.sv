// Register map codes shared by the access engine and the register file.
package vt_regs_pkg;

  // CMD AND TOD_CMD BITS
  localparam int CMD_STREAM_COMMIT = 0;
  localparam int CMD_AN_COMMIT = 1;
  localparam int CMD_SNAPSHOT = 2;
  localparam int CMD_PORT_CLEAR = 3;
  localparam int CMD_RX_STATE_CLEAR = 4;
  localparam int CMD_RX_COUNT_CLEAR = 5;
  localparam int TOD_CMD_SET = 0;
  localparam int TOD_CMD_STEP = 1;
  localparam int TOD_CMD_SLEW = 2;

  // ADDRESS AREAS
  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_CSR,
    AREA_CNT,
    AREA_TBL,
    AREA_TPL,
    AREA_RES,
    AREA_CAP
  } area_e;

  // REGISTERS
  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_CMD,
    REG_STATUS,
    REG_STREAM_CMD,
    REG_START_KEY_LO,
    REG_START_KEY_HI,
    REG_STIME_LO,
    REG_STIME_HI,
    REG_PORT_IPG,
    REG_TOD_SEC,
    REG_TOD_NS,
    REG_TOD_FRAC,
    REG_TOD_INC_NS,
    REG_TOD_INC_FRAC,
    REG_TOD_SET_SEC,
    REG_TOD_SET_NS,
    REG_TOD_STEP_SEC,
    REG_TOD_STEP_NS,
    REG_TOD_SLEW_FRAC,
    REG_TOD_SLEW_CYCLES,
    REG_TOD_CMD,
    REG_TOD_STATUS,
    REG_PPS_SEC,
    REG_PPS_NS,
    REG_PPS_FRAC,
    REG_RUNNING,
    REG_AN_FIRST_SEQ,
    REG_AN_MAX_LEN,
    REG_AN_SIG_OFFSET,
    REG_AN_EDGE,
    REG_SCHED
  } reg_e;

endpackage
