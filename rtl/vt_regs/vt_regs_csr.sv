// Control and status registers, command pulses and the time-of-day controls.
module vt_regs_csr
  import vt_pkg::*;
  import vt_regs_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // ACCESS
    input  logic                         i_read,
    input  logic                         i_write,
    input  reg_e                         i_reg,
    input  logic        [           2:0] i_running_word,    // RUNNING word of the access
    input  logic        [          31:0] i_wdata,
    output logic        [          31:0] o_rdata,
    // VIEWS FROM OTHER PARTS
    input  tod_stat_t                    i_tod_stat,
    input  logic        [TX_STREAMS-1:0] i_stream_running,
    input  logic                         i_commit_busy,
    input  logic                         i_active_bank,
    input  logic        [          31:0] i_an_edge_rdata,
    input  logic        [          31:0] i_sched_rdata,
    // CONTROLS
    output logic                         o_tx_reset,
    output logic                         o_rx_reset,
    output tod_ctrl_t                    o_tod_ctrl,
    output stream_cmd_t                  o_stream_cmd,
    output logic        [           7:0] o_port_ipg,
    output an_cfg_t                      o_an_cfg,
    output logic                         o_snapshot,
    output logic                         o_cnt_clear,
    output logic                         o_rx_state_clear,
    output logic                         o_rx_cnt_clear
);

  // CONSTANTS
  localparam int DATA_W = 32;
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h5654_4741;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic [13:0] AN_MAX_LEN_DEFAULT = 14'(FRAME_MAX);

  // Host-writable state and read latches
  typedef struct packed {
    logic                tx_reset;
    logic                rx_reset;
    logic [31:0]         start_key_lo;
    logic [15:0]         start_key_hi;
    logic [7:0]          port_ipg;
    logic [INC_NS_W-1:0] tod_inc_ns;
    logic [FRAC_W-1:0]   tod_inc_frac;
    logic [SEC_W-1:0]    tod_set_sec;
    logic [NS_W-1:0]     tod_set_ns;
    logic [SEC_W-1:0]    tod_step_sec;
    logic [NS_W-1:0]     tod_step_ns;
    logic [31:0]         tod_slew_frac;
    logic [31:0]         tod_slew_cycles;
    an_cfg_t             an_shadow;
    an_cfg_t             an_active;
    logic [15:0]         stime_hi_latch;
    logic [NS_W-1:0]     tod_ns_latch;
    logic [FRAC_W-1:0]   tod_frac_latch;
  } csr_t;

  localparam an_cfg_t AN_CFG_RESET = '{
      first_seq: '0,
      max_len: AN_MAX_LEN_DEFAULT,
      sig_offset: '0
  };

  localparam csr_t CSR_RESET = '{
      tx_reset: 1'b0,
      rx_reset: 1'b0,
      start_key_lo: '0,
      start_key_hi: '0,
      port_ipg: 8'(PORT_IPG_DEFAULT),
      tod_inc_ns: INC_NS_DEFAULT,
      tod_inc_frac: INC_FRAC_DEFAULT,
      tod_set_sec: '0,
      tod_set_ns: '0,
      tod_step_sec: '0,
      tod_step_ns: '0,
      tod_slew_frac: '0,
      tod_slew_cycles: '0,
      an_shadow: AN_CFG_RESET,
      an_active: AN_CFG_RESET,
      stime_hi_latch: '0,
      tod_ns_latch: '0,
      tod_frac_latch: '0
  };

  // One-cycle command outputs
  typedef struct packed {
    logic snapshot;
    logic cnt_clear;
    logic rx_state_clear;
    logic rx_cnt_clear;
    logic tod_set;
    logic tod_step;
    logic tod_slew;
  } pulse_t;

  csr_t        csr_r;
  csr_t        csr_nxt;
  pulse_t      pulse_r;
  pulse_t      pulse_nxt;
  stream_cmd_t stream_cmd_r;
  stream_cmd_t stream_cmd_nxt;
  stream_op_e  stream_op;

  // REGISTER READ
  always_comb begin
    o_rdata = '0;
    case (i_reg)
      REG_ID: o_rdata = ID_VALUE;
      REG_VERSION: o_rdata = VERSION_VALUE;
      REG_CTRL: o_rdata = {30'd0, csr_r.rx_reset, csr_r.tx_reset};
      REG_STATUS:
      o_rdata = {
        27'd0, i_tod_stat.jump_wait, i_active_bank, csr_r.rx_reset, csr_r.tx_reset, i_commit_busy
      };
      REG_START_KEY_LO: o_rdata = csr_r.start_key_lo;
      REG_START_KEY_HI: o_rdata = {16'd0, csr_r.start_key_hi};
      REG_STIME_LO: o_rdata = i_tod_stat.stime[31:0];
      REG_STIME_HI: o_rdata = {16'd0, csr_r.stime_hi_latch};
      REG_PORT_IPG: o_rdata = {24'd0, csr_r.port_ipg};
      REG_TOD_SEC: o_rdata = i_tod_stat.now.sec;
      REG_TOD_NS: o_rdata = csr_r.tod_ns_latch;
      REG_TOD_FRAC: o_rdata = csr_r.tod_frac_latch;
      REG_TOD_INC_NS: o_rdata = {24'd0, csr_r.tod_inc_ns};
      REG_TOD_INC_FRAC: o_rdata = csr_r.tod_inc_frac;
      REG_TOD_SET_SEC: o_rdata = csr_r.tod_set_sec;
      REG_TOD_SET_NS: o_rdata = csr_r.tod_set_ns;
      REG_TOD_STEP_SEC: o_rdata = csr_r.tod_step_sec;
      REG_TOD_STEP_NS: o_rdata = csr_r.tod_step_ns;
      REG_TOD_SLEW_FRAC: o_rdata = csr_r.tod_slew_frac;
      REG_TOD_SLEW_CYCLES: o_rdata = csr_r.tod_slew_cycles;
      REG_TOD_STATUS: o_rdata = {30'd0, i_tod_stat.pps_seen, i_tod_stat.slew_active};
      REG_PPS_SEC: o_rdata = i_tod_stat.pps.sec;
      REG_PPS_NS: o_rdata = i_tod_stat.pps.ns;
      REG_PPS_FRAC: o_rdata = i_tod_stat.pps.frac;
      REG_RUNNING: o_rdata = i_stream_running[32*i_running_word+:32];
      REG_AN_FIRST_SEQ: o_rdata = csr_r.an_shadow.first_seq;
      REG_AN_MAX_LEN: o_rdata = {18'd0, csr_r.an_shadow.max_len};
      REG_AN_SIG_OFFSET: o_rdata = {26'd0, csr_r.an_shadow.sig_offset};
      REG_AN_EDGE: o_rdata = i_an_edge_rdata;
      REG_SCHED: o_rdata = i_sched_rdata;
      default: o_rdata = '0;
    endcase
  end

  // REGISTER WRITE AND COMMANDS
  always_comb begin
    csr_nxt = csr_r;
    pulse_nxt = '0;
    stream_cmd_nxt = stream_cmd_r;
    stream_cmd_nxt.valid = 1'b0;
    stream_op = stream_op_e'(i_wdata[9:8]);

    if (i_read) begin
      case (i_reg)
        REG_STIME_LO: csr_nxt.stime_hi_latch = i_tod_stat.stime[STIME_W-1:32];
        REG_TOD_SEC: begin
          csr_nxt.tod_ns_latch   = i_tod_stat.now.ns;
          csr_nxt.tod_frac_latch = i_tod_stat.now.frac;
        end
        default: ;
      endcase
    end

    if (i_write) begin
      case (i_reg)
        REG_CTRL: begin
          csr_nxt.tx_reset = i_wdata[0];
          csr_nxt.rx_reset = i_wdata[1];
        end
        REG_CMD: begin
          pulse_nxt.snapshot = i_wdata[CMD_SNAPSHOT];
          pulse_nxt.cnt_clear = i_wdata[CMD_PORT_CLEAR];
          pulse_nxt.rx_state_clear = i_wdata[CMD_RX_STATE_CLEAR];
          pulse_nxt.rx_cnt_clear = i_wdata[CMD_RX_COUNT_CLEAR];
          if (i_wdata[CMD_AN_COMMIT]) begin
            csr_nxt.an_active = csr_r.an_shadow;
          end
        end
        REG_STREAM_CMD: begin
          stream_cmd_nxt.valid = (stream_op == SCMD_START) || (stream_op == SCMD_STOP);
          stream_cmd_nxt.op = stream_op;
          stream_cmd_nxt.all = i_wdata[16];
          stream_cmd_nxt.stream = i_wdata[TX_SID_W-1:0];
          stream_cmd_nxt.start_key = {csr_r.start_key_hi, csr_r.start_key_lo};
        end
        REG_START_KEY_LO:    csr_nxt.start_key_lo = i_wdata;
        REG_START_KEY_HI:    csr_nxt.start_key_hi = i_wdata[15:0];
        REG_PORT_IPG:        csr_nxt.port_ipg = i_wdata[7:0];
        REG_TOD_INC_NS:      csr_nxt.tod_inc_ns = i_wdata[INC_NS_W-1:0];
        REG_TOD_INC_FRAC:    csr_nxt.tod_inc_frac = i_wdata;
        REG_TOD_SET_SEC:     csr_nxt.tod_set_sec = i_wdata;
        REG_TOD_SET_NS:      csr_nxt.tod_set_ns = i_wdata;
        REG_TOD_STEP_SEC:    csr_nxt.tod_step_sec = i_wdata;
        REG_TOD_STEP_NS:     csr_nxt.tod_step_ns = i_wdata;
        REG_TOD_SLEW_FRAC:   csr_nxt.tod_slew_frac = i_wdata;
        REG_TOD_SLEW_CYCLES: csr_nxt.tod_slew_cycles = i_wdata;
        REG_TOD_CMD: begin
          pulse_nxt.tod_set  = i_wdata[TOD_CMD_SET];
          pulse_nxt.tod_step = i_wdata[TOD_CMD_STEP];
          pulse_nxt.tod_slew = i_wdata[TOD_CMD_SLEW];
        end
        REG_AN_FIRST_SEQ:    csr_nxt.an_shadow.first_seq = i_wdata;
        REG_AN_MAX_LEN:      csr_nxt.an_shadow.max_len = i_wdata[LEN_W-1:0];
        REG_AN_SIG_OFFSET:   csr_nxt.an_shadow.sig_offset = i_wdata[5:0];
        default:             ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csr_r <= CSR_RESET;
      pulse_r <= '0;
      stream_cmd_r <= '0;
    end else begin
      csr_r <= csr_nxt;
      pulse_r <= pulse_nxt;
      stream_cmd_r <= stream_cmd_nxt;
    end
  end

  // OUTPUTS
  assign o_tx_reset = csr_r.tx_reset;
  assign o_rx_reset = csr_r.rx_reset;
  assign o_port_ipg = csr_r.port_ipg;
  assign o_an_cfg = csr_r.an_active;
  assign o_stream_cmd = stream_cmd_r;
  assign o_snapshot = pulse_r.snapshot;
  assign o_cnt_clear = pulse_r.cnt_clear;
  assign o_rx_state_clear = pulse_r.rx_state_clear;
  assign o_rx_cnt_clear = pulse_r.rx_cnt_clear;

  always_comb begin
    o_tod_ctrl.set = pulse_r.tod_set;
    o_tod_ctrl.step = pulse_r.tod_step;
    o_tod_ctrl.slew = pulse_r.tod_slew;
    o_tod_ctrl.set_sec = csr_r.tod_set_sec;
    o_tod_ctrl.set_ns = csr_r.tod_set_ns;
    o_tod_ctrl.step_sec = csr_r.tod_step_sec;
    o_tod_ctrl.step_ns = csr_r.tod_step_ns;
    o_tod_ctrl.inc_ns = csr_r.tod_inc_ns;
    o_tod_ctrl.inc_frac = csr_r.tod_inc_frac;
    o_tod_ctrl.slew_frac = csr_r.tod_slew_frac;
    o_tod_ctrl.slew_cycles = csr_r.tod_slew_cycles;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_write))
  else $error("vt_regs_csr: read and write in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tod_ctrl.inc_ns == INC_NS_DEFAULT)
  else $error("vt_regs_csr: increment nanoseconds other than the one accepted");
`endif

endmodule
