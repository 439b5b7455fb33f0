// Host register file, stream and analyzer shadow tables, and memory windows.
module vt_regs
  import vt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // AXI4-LITE
    input logic i_axil_awvalid,
    output logic o_axil_awready,
    input logic [19:0] i_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection is ignored
    input logic [2:0] i_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_axil_wvalid,
    output logic o_axil_wready,
    input logic [31:0] i_axil_wdata,
    input logic [3:0] i_axil_wstrb,
    output logic o_axil_bvalid,
    input logic i_axil_bready,
    output logic [1:0] o_axil_bresp,
    input logic i_axil_arvalid,
    output logic o_axil_arready,
    input logic [19:0] i_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection is ignored
    input logic [2:0] i_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_axil_rvalid,
    input logic i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [1:0] o_axil_rresp,
    // PATH RESETS
    output logic o_tx_rst_n,
    output logic o_rx_rst_n,
    // TIME OF DAY
    output tod_ctrl_t o_tod_ctrl,
    input tod_stat_t i_tod_stat,
    // SCHEDULER
    output stream_cmd_t o_stream_cmd,
    input logic i_stream_cmd_ready,
    output logic o_commit,
    output logic o_gen_bank,
    input logic [TX_STREAMS-1:0] i_stream_running,
    input tbl_req_t i_gen_tbl_req,
    output tbl_rsp_t o_gen_tbl_rsp,
    input logic i_release_valid,
    input logic i_release_bank,
    // FRAME BUILDER
    input tbl_req_t i_bld_tbl_req,
    output tbl_rsp_t o_bld_tbl_rsp,
    input logic i_bld_done_valid,
    input logic i_bld_done_bank,
    output win_req_t o_tpl_win_req,
    input win_rsp_t i_tpl_win_rsp,
    // PORT
    output logic [7:0] o_port_ipg,
    // ANALYZER
    output an_cfg_t o_an_cfg,
    output an_edges_t o_lat_edges,
    output logic o_rx_state_clear,
    output logic o_rx_cnt_clear,
    output win_req_t o_seq_win_req,
    input win_rsp_t i_seq_win_rsp,
    output win_req_t o_lat_win_req,
    input win_rsp_t i_lat_win_rsp,
    // PORT STATISTICS
    output logic o_snapshot,
    output logic o_cnt_clear,
    output win_req_t o_cnt_win_req,
    input win_rsp_t i_cnt_win_rsp,
    // CAPTURE
    output win_req_t o_cap_win_req,
    input win_rsp_t i_cap_win_rsp,
    // SCHEDULER
    output mix_cfg_t o_mix,
    output logic [TX_SID_W-1:0] o_abs_skip_sel,  // ABS_SKIP_SELECT
    input logic [31:0] i_abs_skip_count  // count of that stream, 4 cycles after a change
);

  // CONSTANTS
  localparam int ADDR_W = 20;
  localparam int DATA_W = 32;
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h5654_4741;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [ADDR_W-1:0] CNT_BASE = 20'h0_0400;
  localparam logic [ADDR_W-1:0] TPL_BASE = 20'h2_0000;
  localparam logic [ADDR_W-1:0] RES_BASE = 20'h4_0000;
  localparam logic [13:0] AN_MAX_LEN_DEFAULT = 14'(FRAME_MAX);
  // TOD_INC_NS takes no other value, because below about 1.6 ns a gated frame
  // freed by the SET and STEP wait limit could start before its key.
  localparam logic [DATA_W-1:0] TOD_INC_NS_ONLY = DATA_W'(INC_NS_DEFAULT);

  // CMD and TOD_CMD bits
  localparam int CMD_STREAM_COMMIT = 0;
  localparam int CMD_AN_COMMIT = 1;
  localparam int CMD_SNAPSHOT = 2;
  localparam int CMD_PORT_CLEAR = 3;
  localparam int CMD_RX_STATE_CLEAR = 4;
  localparam int CMD_RX_COUNT_CLEAR = 5;
  localparam int TOD_CMD_SET = 0;
  localparam int TOD_CMD_STEP = 1;
  localparam int TOD_CMD_SLEW = 2;

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_CSR,
    AREA_CNT,
    AREA_TBL,
    AREA_TPL,
    AREA_RES,
    AREA_CAP
  } area_e;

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

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_DECODE,
    ENG_EXEC,
    ENG_WIN,
    ENG_TBL
  } eng_state_e;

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

  // HOST ACCESS
  logic                     req_valid;
  logic                     req_we;
  logic        [ADDR_W-1:0] req_addr;
  logic        [DATA_W-1:0] req_wdata;
  logic                     req_strb_ok;

  // ACCESS ENGINE
  eng_state_e               state_r;
  eng_state_e               state_nxt;
  logic                     op_we_r;
  logic                     op_we_nxt;
  logic        [ADDR_W-1:0] op_addr_r;
  logic        [ADDR_W-1:0] op_addr_nxt;
  logic        [DATA_W-1:0] op_wdata_r;
  logic        [DATA_W-1:0] op_wdata_nxt;
  logic                     op_strb_ok_r;
  logic                     op_strb_ok_nxt;
  area_e                    dec_area;
  reg_e                     dec_reg;
  logic                     dec_ro;
  logic                     dec_err;
  area_e                    area_r;
  reg_e                     reg_r;
  logic                     err_r;
  logic                     exec;
  logic                     commit_wait;
  logic                     csr_go;
  logic                     cmd_wait;
  logic                     tbl_host_en;
  logic        [DATA_W-1:0] csr_rdata;
  logic        [      31:0] an_edge_rdata;
  logic                     res_lat;
  logic        [DATA_W-1:0] win_rdata;
  logic                     win_ack;
  logic                     win_err;
  logic                     resp_go;
  logic                     resp_err;
  logic        [DATA_W-1:0] resp_data;

  // WINDOW REQUESTS
  win_req_t                 tpl_req_r;
  win_req_t                 tpl_req_nxt;
  win_req_t                 seq_req_r;
  win_req_t                 seq_req_nxt;
  win_req_t                 lat_req_r;
  win_req_t                 lat_req_nxt;
  win_req_t                 cnt_req_r;
  win_req_t                 cnt_req_nxt;
  win_req_t                 cap_req_r;
  win_req_t                 cap_req_nxt;

  // REGISTERS AND COMMANDS
  csr_t                     csr_r;
  csr_t                     csr_nxt;
  pulse_t                   pulse_r;
  pulse_t                   pulse_nxt;
  stream_cmd_t              stream_cmd_r;
  stream_cmd_t              stream_cmd_nxt;
  stream_op_e               stream_op;

  // STREAM TABLE
  logic                     commit_busy;
  logic                     commit_go;
  logic                     active_bank;
  logic        [DATA_W-1:0] tbl_host_rdata;

  // SCHEDULER REGISTERS
  logic                     sched_mapped;
  logic                     sched_read_only;
  logic                     sched_wait;
  logic        [DATA_W-1:0] sched_rdata;

  // AXI FRONT END
  vt_regs_axi #(
      .ADDR_W(ADDR_W)
  ) u_axi (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_req_valid   (req_valid),
      .o_req_we      (req_we),
      .o_req_addr    (req_addr),
      .o_req_wdata   (req_wdata),
      .o_req_strb_ok (req_strb_ok),
      .i_rsp_valid   (resp_go),
      .i_rsp_we      (op_we_r),
      .i_rsp_err     (resp_err),
      .i_rsp_rdata   (resp_data)
  );

  // ADDRESS DECODE
  always_comb begin
    dec_area = AREA_NONE;
    dec_reg  = REG_NONE;

    if (op_addr_r[19:12] == 8'h00) begin
      if (op_addr_r[11:7] == 5'h00) begin
        case (op_addr_r[6:2])
          5'h00:   dec_reg = REG_ID;
          5'h01:   dec_reg = REG_VERSION;
          5'h02:   dec_reg = REG_CTRL;
          5'h03:   dec_reg = REG_CMD;
          5'h04:   dec_reg = REG_STATUS;
          5'h05:   dec_reg = REG_STREAM_CMD;
          5'h06:   dec_reg = REG_START_KEY_LO;
          5'h07:   dec_reg = REG_START_KEY_HI;
          5'h08:   dec_reg = REG_STIME_LO;
          5'h09:   dec_reg = REG_STIME_HI;
          5'h0A:   dec_reg = REG_PORT_IPG;
          5'h10:   dec_reg = REG_TOD_SEC;
          5'h11:   dec_reg = REG_TOD_NS;
          5'h12:   dec_reg = REG_TOD_FRAC;
          5'h13:   dec_reg = REG_TOD_INC_NS;
          5'h14:   dec_reg = REG_TOD_INC_FRAC;
          5'h15:   dec_reg = REG_TOD_SET_SEC;
          5'h16:   dec_reg = REG_TOD_SET_NS;
          5'h17:   dec_reg = REG_TOD_STEP_SEC;
          5'h18:   dec_reg = REG_TOD_STEP_NS;
          5'h19:   dec_reg = REG_TOD_SLEW_FRAC;
          5'h1A:   dec_reg = REG_TOD_SLEW_CYCLES;
          5'h1B:   dec_reg = REG_TOD_CMD;
          5'h1C:   dec_reg = REG_TOD_STATUS;
          5'h1D:   dec_reg = REG_PPS_SEC;
          5'h1E:   dec_reg = REG_PPS_NS;
          5'h1F:   dec_reg = REG_PPS_FRAC;
          default: dec_reg = REG_NONE;
        endcase
      end else if (op_addr_r[11:5] == 7'h04) begin
        dec_reg = REG_RUNNING;
      end else if ((op_addr_r[11:7] == 5'h02) && sched_mapped) begin
        dec_reg = REG_SCHED;
      end else if (op_addr_r[11:10] == 2'b01) begin
        dec_area = AREA_CNT;
      end else if (op_addr_r[11:8] == 4'h2) begin
        dec_area = AREA_CAP;
      end
    end else if (op_addr_r[19:12] == 8'h01) begin
      if (op_addr_r[11:4] == 8'h00) begin
        case (op_addr_r[3:2])
          2'd0:    dec_reg = REG_AN_FIRST_SEQ;
          2'd1:    dec_reg = REG_AN_MAX_LEN;
          2'd2:    dec_reg = REG_AN_SIG_OFFSET;
          default: dec_reg = REG_NONE;
        endcase
      end else if (op_addr_r[11:6] == 6'h01) begin
        dec_reg = REG_AN_EDGE;
      end
    end else if ((op_addr_r[19:15] == 5'b0_0001) || (op_addr_r[19:15] == 5'b0_0010)) begin
      dec_area = AREA_TBL;
    end else if (op_addr_r[19:17] == 3'b001) begin
      dec_area = AREA_TPL;
    end else if (op_addr_r[19:18] == 2'b01) begin
      dec_area = AREA_RES;
    end else if (op_addr_r[19:16] == 4'h8) begin
      dec_area = AREA_CAP;
    end

    if (dec_reg != REG_NONE) begin
      dec_area = AREA_CSR;
    end

    case (dec_reg)
      REG_ID, REG_VERSION, REG_STATUS, REG_STIME_LO, REG_STIME_HI, REG_TOD_SEC, REG_TOD_NS,
          REG_TOD_FRAC, REG_TOD_STATUS, REG_PPS_SEC, REG_PPS_NS, REG_PPS_FRAC, REG_RUNNING:
      dec_ro = 1'b1;
      REG_SCHED: dec_ro = sched_read_only;
      default: dec_ro = (dec_area == AREA_CNT) || (dec_area == AREA_RES);
    endcase

    dec_err = (op_addr_r[1:0] != 2'b00) || (op_we_r && !op_strb_ok_r) ||
        (dec_area == AREA_NONE) || (op_we_r && dec_ro) ||
        (op_we_r && (dec_reg == REG_TOD_INC_NS) && (op_wdata_r != TOD_INC_NS_ONLY)) ||
        ((dec_area == AREA_TPL) && csr_r.tx_reset) ||
        ((dec_reg == REG_STREAM_CMD) && csr_r.tx_reset) ||
        ((dec_area == AREA_RES) && csr_r.rx_reset) ||
        ((dec_area == AREA_CAP) && csr_r.rx_reset);
  end

  // ENGINE
  // Latency words of the results and the whole histogram window belong to
  // the latency unit.
  assign res_lat = op_addr_r[17] || op_addr_r[6];

  assign exec = (state_r == ENG_EXEC) && !err_r;
  assign commit_wait = (reg_r == REG_CMD) && op_wdata_r[CMD_STREAM_COMMIT] && commit_busy;
  // A stream command waits while the scheduler's command queue is full.
  assign cmd_wait = (reg_r == REG_STREAM_CMD) && !i_stream_cmd_ready;
  assign csr_go = exec && (area_r == AREA_CSR) && !(op_we_r && (commit_wait || cmd_wait)) &&
      !((reg_r == REG_SCHED) && sched_wait);
  assign tbl_host_en = exec && (area_r == AREA_TBL) && !commit_busy;

  always_comb begin
    win_ack   = 1'b0;
    win_err   = 1'b0;
    win_rdata = '0;
    case (area_r)
      AREA_TPL: begin
        win_ack   = i_tpl_win_rsp.ack;
        win_err   = i_tpl_win_rsp.err;
        win_rdata = i_tpl_win_rsp.rdata;
      end
      AREA_RES: begin
        if (res_lat) begin
          win_ack   = i_lat_win_rsp.ack;
          win_err   = i_lat_win_rsp.err;
          win_rdata = i_lat_win_rsp.rdata;
        end else begin
          win_ack   = i_seq_win_rsp.ack;
          win_err   = i_seq_win_rsp.err;
          win_rdata = i_seq_win_rsp.rdata;
        end
      end
      AREA_CNT: begin
        win_ack   = i_cnt_win_rsp.ack;
        win_err   = i_cnt_win_rsp.err;
        win_rdata = i_cnt_win_rsp.rdata;
      end
      AREA_CAP: begin
        win_ack   = i_cap_win_rsp.ack;
        win_err   = i_cap_win_rsp.err;
        win_rdata = i_cap_win_rsp.rdata;
      end
      default: begin
        win_ack = 1'b0;
      end
    endcase
  end

  always_comb begin
    state_nxt = state_r;
    op_we_nxt = op_we_r;
    op_addr_nxt = op_addr_r;
    op_wdata_nxt = op_wdata_r;
    op_strb_ok_nxt = op_strb_ok_r;
    resp_go = 1'b0;
    resp_err = 1'b0;
    resp_data = '0;

    case (state_r)
      ENG_IDLE: begin
        if (req_valid) begin
          op_we_nxt = req_we;
          op_addr_nxt = req_addr;
          op_wdata_nxt = req_wdata;
          op_strb_ok_nxt = req_strb_ok;
          state_nxt = ENG_DECODE;
        end
      end

      ENG_DECODE: begin
        state_nxt = ENG_EXEC;
      end

      ENG_EXEC: begin
        if (err_r) begin
          resp_go  = 1'b1;
          resp_err = 1'b1;
        end else begin
          case (area_r)
            AREA_CSR: begin
              if (csr_go) begin
                resp_go   = 1'b1;
                resp_data = csr_rdata;
              end
            end
            AREA_TBL: begin
              if (tbl_host_en) begin
                state_nxt = ENG_TBL;
              end
            end
            default: begin
              state_nxt = ENG_WIN;
            end
          endcase
        end
      end

      ENG_WIN: begin
        if (win_ack) begin
          resp_go   = 1'b1;
          resp_err  = win_err;
          resp_data = win_rdata;
        end
      end

      ENG_TBL: begin
        resp_go   = 1'b1;
        resp_data = tbl_host_rdata;
      end

      default: begin
        state_nxt = ENG_IDLE;
      end
    endcase

    if (resp_go) begin
      state_nxt = ENG_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
      op_we_r <= 1'b0;
      area_r  <= AREA_NONE;
      reg_r   <= REG_NONE;
      err_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      op_we_r <= op_we_nxt;
      if (state_r == ENG_DECODE) begin
        area_r <= dec_area;
        reg_r  <= dec_reg;
        err_r  <= dec_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_addr_r <= op_addr_nxt;
    op_wdata_r <= op_wdata_nxt;
    op_strb_ok_r <= op_strb_ok_nxt;
  end

  // WINDOW REQUESTS
  // Each request holds until its ack. The window offset drops the base.
  always_comb begin
    tpl_req_nxt = tpl_req_r;
    seq_req_nxt = seq_req_r;
    lat_req_nxt = lat_req_r;
    cnt_req_nxt = cnt_req_r;
    cap_req_nxt = cap_req_r;

    if (i_tpl_win_rsp.ack) begin
      tpl_req_nxt.valid = 1'b0;
    end
    if (i_seq_win_rsp.ack) begin
      seq_req_nxt.valid = 1'b0;
    end
    if (i_lat_win_rsp.ack) begin
      lat_req_nxt.valid = 1'b0;
    end
    if (i_cnt_win_rsp.ack) begin
      cnt_req_nxt.valid = 1'b0;
    end
    if (i_cap_win_rsp.ack) begin
      cap_req_nxt.valid = 1'b0;
    end

    if (exec && (state_nxt == ENG_WIN)) begin
      case (area_r)
        AREA_TPL: begin
          tpl_req_nxt.valid = 1'b1;
          tpl_req_nxt.we = op_we_r;
          tpl_req_nxt.addr = op_addr_r - TPL_BASE;
          tpl_req_nxt.wdata = op_wdata_r;
        end
        AREA_RES: begin
          if (res_lat) begin
            lat_req_nxt.valid = 1'b1;
            lat_req_nxt.we = 1'b0;
            lat_req_nxt.addr = op_addr_r - RES_BASE;
            lat_req_nxt.wdata = '0;
          end else begin
            seq_req_nxt.valid = 1'b1;
            seq_req_nxt.we = 1'b0;
            seq_req_nxt.addr = op_addr_r - RES_BASE;
            seq_req_nxt.wdata = '0;
          end
        end
        AREA_CAP: begin
          cap_req_nxt.valid = 1'b1;
          cap_req_nxt.we = op_we_r;
          cap_req_nxt.addr = op_addr_r;
          cap_req_nxt.wdata = op_wdata_r;
        end
        default: begin
          cnt_req_nxt.valid = 1'b1;
          cnt_req_nxt.we = 1'b0;
          cnt_req_nxt.addr = op_addr_r - CNT_BASE;
          cnt_req_nxt.wdata = '0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tpl_req_r <= '0;
      seq_req_r <= '0;
      lat_req_r <= '0;
      cnt_req_r <= '0;
      cap_req_r <= '0;
    end else begin
      tpl_req_r <= tpl_req_nxt;
      seq_req_r <= seq_req_nxt;
      lat_req_r <= lat_req_nxt;
      cnt_req_r <= cnt_req_nxt;
      cap_req_r <= cap_req_nxt;
    end
  end

  assign o_tpl_win_req = tpl_req_r;
  assign o_seq_win_req = seq_req_r;
  assign o_lat_win_req = lat_req_r;
  assign o_cnt_win_req = cnt_req_r;
  assign o_cap_win_req = cap_req_r;

  // REGISTER READ
  always_comb begin
    csr_rdata = '0;
    case (reg_r)
      REG_ID: csr_rdata = ID_VALUE;
      REG_VERSION: csr_rdata = VERSION_VALUE;
      REG_CTRL: csr_rdata = {30'd0, csr_r.rx_reset, csr_r.tx_reset};
      REG_STATUS:
      csr_rdata = {
        27'd0, i_tod_stat.jump_wait, active_bank, csr_r.rx_reset, csr_r.tx_reset, commit_busy
      };
      REG_START_KEY_LO: csr_rdata = csr_r.start_key_lo;
      REG_START_KEY_HI: csr_rdata = {16'd0, csr_r.start_key_hi};
      REG_STIME_LO: csr_rdata = i_tod_stat.stime[31:0];
      REG_STIME_HI: csr_rdata = {16'd0, csr_r.stime_hi_latch};
      REG_PORT_IPG: csr_rdata = {24'd0, csr_r.port_ipg};
      REG_TOD_SEC: csr_rdata = i_tod_stat.now.sec;
      REG_TOD_NS: csr_rdata = csr_r.tod_ns_latch;
      REG_TOD_FRAC: csr_rdata = csr_r.tod_frac_latch;
      REG_TOD_INC_NS: csr_rdata = {24'd0, csr_r.tod_inc_ns};
      REG_TOD_INC_FRAC: csr_rdata = csr_r.tod_inc_frac;
      REG_TOD_SET_SEC: csr_rdata = csr_r.tod_set_sec;
      REG_TOD_SET_NS: csr_rdata = csr_r.tod_set_ns;
      REG_TOD_STEP_SEC: csr_rdata = csr_r.tod_step_sec;
      REG_TOD_STEP_NS: csr_rdata = csr_r.tod_step_ns;
      REG_TOD_SLEW_FRAC: csr_rdata = csr_r.tod_slew_frac;
      REG_TOD_SLEW_CYCLES: csr_rdata = csr_r.tod_slew_cycles;
      REG_TOD_STATUS: csr_rdata = {30'd0, i_tod_stat.pps_seen, i_tod_stat.slew_active};
      REG_PPS_SEC: csr_rdata = i_tod_stat.pps.sec;
      REG_PPS_NS: csr_rdata = i_tod_stat.pps.ns;
      REG_PPS_FRAC: csr_rdata = i_tod_stat.pps.frac;
      REG_RUNNING: csr_rdata = i_stream_running[32*op_addr_r[4:2]+:32];
      REG_AN_FIRST_SEQ: csr_rdata = csr_r.an_shadow.first_seq;
      REG_AN_MAX_LEN: csr_rdata = {18'd0, csr_r.an_shadow.max_len};
      REG_AN_SIG_OFFSET: csr_rdata = {26'd0, csr_r.an_shadow.sig_offset};
      REG_AN_EDGE: csr_rdata = an_edge_rdata;
      REG_SCHED: csr_rdata = sched_rdata;
      default: csr_rdata = '0;
    endcase
  end

  // REGISTER WRITE AND COMMANDS
  assign commit_go = csr_go && op_we_r && (reg_r == REG_CMD) && op_wdata_r[CMD_STREAM_COMMIT];

  always_comb begin
    csr_nxt = csr_r;
    pulse_nxt = '0;
    stream_cmd_nxt = stream_cmd_r;
    stream_cmd_nxt.valid = 1'b0;
    stream_op = stream_op_e'(op_wdata_r[9:8]);

    if (csr_go && !op_we_r) begin
      case (reg_r)
        REG_STIME_LO: csr_nxt.stime_hi_latch = i_tod_stat.stime[STIME_W-1:32];
        REG_TOD_SEC: begin
          csr_nxt.tod_ns_latch   = i_tod_stat.now.ns;
          csr_nxt.tod_frac_latch = i_tod_stat.now.frac;
        end
        default: ;
      endcase
    end

    if (csr_go && op_we_r) begin
      case (reg_r)
        REG_CTRL: begin
          csr_nxt.tx_reset = op_wdata_r[0];
          csr_nxt.rx_reset = op_wdata_r[1];
        end
        REG_CMD: begin
          pulse_nxt.snapshot = op_wdata_r[CMD_SNAPSHOT];
          pulse_nxt.cnt_clear = op_wdata_r[CMD_PORT_CLEAR];
          pulse_nxt.rx_state_clear = op_wdata_r[CMD_RX_STATE_CLEAR];
          pulse_nxt.rx_cnt_clear = op_wdata_r[CMD_RX_COUNT_CLEAR];
          if (op_wdata_r[CMD_AN_COMMIT]) begin
            csr_nxt.an_active = csr_r.an_shadow;
          end
        end
        REG_STREAM_CMD: begin
          stream_cmd_nxt.valid = (stream_op == SCMD_START) || (stream_op == SCMD_STOP);
          stream_cmd_nxt.op = stream_op;
          stream_cmd_nxt.all = op_wdata_r[16];
          stream_cmd_nxt.stream = op_wdata_r[TX_SID_W-1:0];
          stream_cmd_nxt.start_key = {csr_r.start_key_hi, csr_r.start_key_lo};
        end
        REG_START_KEY_LO:    csr_nxt.start_key_lo = op_wdata_r;
        REG_START_KEY_HI:    csr_nxt.start_key_hi = op_wdata_r[15:0];
        REG_PORT_IPG:        csr_nxt.port_ipg = op_wdata_r[7:0];
        REG_TOD_INC_NS:      csr_nxt.tod_inc_ns = op_wdata_r[INC_NS_W-1:0];
        REG_TOD_INC_FRAC:    csr_nxt.tod_inc_frac = op_wdata_r;
        REG_TOD_SET_SEC:     csr_nxt.tod_set_sec = op_wdata_r;
        REG_TOD_SET_NS:      csr_nxt.tod_set_ns = op_wdata_r;
        REG_TOD_STEP_SEC:    csr_nxt.tod_step_sec = op_wdata_r;
        REG_TOD_STEP_NS:     csr_nxt.tod_step_ns = op_wdata_r;
        REG_TOD_SLEW_FRAC:   csr_nxt.tod_slew_frac = op_wdata_r;
        REG_TOD_SLEW_CYCLES: csr_nxt.tod_slew_cycles = op_wdata_r;
        REG_TOD_CMD: begin
          pulse_nxt.tod_set  = op_wdata_r[TOD_CMD_SET];
          pulse_nxt.tod_step = op_wdata_r[TOD_CMD_STEP];
          pulse_nxt.tod_slew = op_wdata_r[TOD_CMD_SLEW];
        end
        REG_AN_FIRST_SEQ:    csr_nxt.an_shadow.first_seq = op_wdata_r;
        REG_AN_MAX_LEN:      csr_nxt.an_shadow.max_len = op_wdata_r[LEN_W-1:0];
        REG_AN_SIG_OFFSET:   csr_nxt.an_shadow.sig_offset = op_wdata_r[5:0];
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

  // LATENCY HISTOGRAM EDGES
  vt_regs_an u_an (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_write (csr_go && op_we_r && (reg_r == REG_AN_EDGE)),
      .i_commit(csr_go && op_we_r && (reg_r == REG_CMD) && op_wdata_r[CMD_AN_COMMIT]),
      .i_index (op_addr_r[2+:AN_LAT_EDGE_INDEX_W]),
      .i_wdata (op_wdata_r),
      .o_rdata (an_edge_rdata),
      .o_edges (o_lat_edges)
  );

  // OUTPUTS
  // The path resets follow the block reset in the same cycle.
  assign o_tx_rst_n = i_rst_n && !csr_r.tx_reset;
  assign o_rx_rst_n = i_rst_n && !csr_r.rx_reset;

  assign o_port_ipg = csr_r.port_ipg;
  assign o_an_cfg = csr_r.an_active;
  assign o_stream_cmd = stream_cmd_r;
  assign o_gen_bank = active_bank;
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

  // STREAM TABLE
  vt_regs_stream u_stream (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_rst_n      (o_tx_rst_n),
      .i_commit        (commit_go),
      .o_commit        (o_commit),
      .o_commit_busy   (commit_busy),
      .o_active_bank   (active_bank),
      .i_release_valid (i_release_valid),
      .i_release_bank  (i_release_bank),
      .i_bld_done_valid(i_bld_done_valid),
      .i_bld_done_bank (i_bld_done_bank),
      .i_gen_tbl_req   (i_gen_tbl_req),
      .o_gen_tbl_rsp   (o_gen_tbl_rsp),
      .i_bld_tbl_req   (i_bld_tbl_req),
      .o_bld_tbl_rsp   (o_bld_tbl_rsp),
      .i_host_en       (tbl_host_en),
      .i_host_we       (op_we_r),
      .i_host_row      (op_addr_r[14:7]),
      .i_host_word     ({op_addr_r[16], op_addr_r[6:2]}),
      .i_host_wdata    (op_wdata_r),
      .o_host_rdata    (tbl_host_rdata)
  );

  // SCHEDULER REGISTERS
  vt_regs_sched u_sched_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_we            (csr_go && op_we_r && (reg_r == REG_SCHED)),
      .i_word          (op_addr_r[6:2]),
      .i_wdata         (op_wdata_r[LEN_W-1:0]),
      .o_rdata         (sched_rdata),
      .o_mapped        (sched_mapped),
      .o_read_only     (sched_read_only),
      .o_wait          (sched_wait),
      .i_commit        (o_commit),
      .o_mix           (o_mix),
      .o_abs_skip_sel  (o_abs_skip_sel),
      .i_abs_skip_count(i_abs_skip_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tx_rst_n && !o_rx_rst_n)
  else $error("vt_regs: path reset released during the block reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tpl_req_r.valid, seq_req_r.valid, lat_req_r.valid, cnt_req_r.valid}
  ))
  else $error("vt_regs: two window requests at once");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tpl_req_r.valid && !i_tpl_win_rsp.ack |=> tpl_req_r.valid && $stable(
      tpl_req_r
  ))
  else $error("vt_regs: template request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_req_r.valid && !i_seq_win_rsp.ack |=> seq_req_r.valid && $stable(
      seq_req_r
  ))
  else $error("vt_regs: sequence request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lat_req_r.valid && !i_lat_win_rsp.ack |=> lat_req_r.valid && $stable(
      lat_req_r
  ))
  else $error("vt_regs: latency request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cnt_req_r.valid && !i_cnt_win_rsp.ack |=> cnt_req_r.valid && $stable(
      cnt_req_r
  ))
  else $error("vt_regs: counter request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_req_r.valid && !i_cap_win_rsp.ack |=> cap_req_r.valid && $stable(
      cap_req_r
  ))
  else $error("vt_regs: capture request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> o_gen_bank != $past(
      o_gen_bank
  ))
  else $error("vt_regs: commit pulse without a bank flip");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_bank != $past(
      o_gen_bank
  ) |-> o_commit)
  else $error("vt_regs: bank flip without a commit pulse");

`endif

endmodule
