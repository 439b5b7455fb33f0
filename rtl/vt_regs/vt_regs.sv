// Register unit: the access engine between the AXI4-Lite front end and the register parts.
module vt_regs
  import vt_pkg::*;
  import vt_regs_pkg::*;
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
    input logic i_sched_cache_fill,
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
  // TOD_INC_NS takes no other value and a slew at most 2^28 fraction units
  // either way, because below about 1.6 ns a gated frame freed by the SET and
  // STEP wait limit could start before its key.
  localparam logic [DATA_W-1:0] TOD_INC_NS_ONLY = DATA_W'(INC_NS_DEFAULT);
  localparam logic signed [DATA_W-1:0] TOD_SLEW_MAX = DATA_W'(32'sh1000_0000);

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_DECODE,
    ENG_EXEC,
    ENG_WIN,
    ENG_TBL
  } eng_state_e;

  // HOST ACCESS
  logic                    req_valid;
  logic                    req_we;
  logic       [ADDR_W-1:0] req_addr;
  logic       [DATA_W-1:0] req_wdata;
  logic                    req_strb_ok;

  // ACCESS ENGINE
  eng_state_e              state_r;
  eng_state_e              state_nxt;
  logic                    op_we_r;
  logic                    op_we_nxt;
  logic       [ADDR_W-1:0] op_addr_r;
  logic       [ADDR_W-1:0] op_addr_nxt;
  logic       [DATA_W-1:0] op_wdata_r;
  logic       [DATA_W-1:0] op_wdata_nxt;
  logic                    op_strb_ok_r;
  logic                    op_strb_ok_nxt;
  area_e                   dec_area;
  reg_e                    dec_reg;
  logic                    dec_ro;
  logic                    dec_err;
  logic                    slew_ok;
  area_e                   area_r;
  reg_e                    reg_r;
  logic                    err_r;
  logic                    exec;
  logic                    commit_wait;
  logic                    csr_go;
  logic                    cmd_wait;
  logic                    tbl_host_en;
  logic                    res_lat;
  logic                    resp_go;
  logic                    resp_err;
  logic       [DATA_W-1:0] resp_data;

  // WINDOWS
  logic                    win_start;
  logic       [DATA_W-1:0] win_rdata;
  logic                    win_ack;
  logic                    win_err;

  // REGISTER FILE
  logic                    csr_read;
  logic                    csr_write;
  logic       [DATA_W-1:0] csr_rdata;
  logic                    tx_reset;
  logic                    rx_reset;
  logic       [      31:0] an_edge_rdata;

  // STREAM TABLE
  logic                    commit_busy;
  logic                    commit_go;
  logic                    active_bank;
  logic       [DATA_W-1:0] tbl_host_rdata;

  // SCHEDULER REGISTERS
  logic                    sched_mapped;
  logic                    sched_read_only;
  logic                    sched_wait;
  logic       [DATA_W-1:0] sched_rdata;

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

    slew_ok = ($signed(op_wdata_r) <= TOD_SLEW_MAX) && ($signed(op_wdata_r) >= -TOD_SLEW_MAX);
    dec_err = (op_addr_r[1:0] != 2'b00) || (op_we_r && !op_strb_ok_r) ||
        (dec_area == AREA_NONE) || (op_we_r && dec_ro) ||
        (op_we_r && (dec_reg == REG_TOD_INC_NS) && (op_wdata_r != TOD_INC_NS_ONLY)) ||
        (op_we_r && (dec_reg == REG_TOD_SLEW_FRAC) && !slew_ok) ||
        ((dec_area == AREA_TPL) && tx_reset) ||
        ((dec_reg == REG_STREAM_CMD) && tx_reset) ||
        ((dec_area == AREA_RES) && rx_reset) ||
        ((dec_area == AREA_CAP) && rx_reset);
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

  // WINDOWS
  assign win_start = exec && (state_nxt == ENG_WIN);

  vt_regs_win #(
      .ADDR_W(ADDR_W)
  ) u_win (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (win_start),
      .i_area       (area_r),
      .i_res_lat    (res_lat),
      .i_we         (op_we_r),
      .i_addr       (op_addr_r),
      .i_wdata      (op_wdata_r),
      .o_ack        (win_ack),
      .o_err        (win_err),
      .o_rdata      (win_rdata),
      .o_tpl_win_req(o_tpl_win_req),
      .i_tpl_win_rsp(i_tpl_win_rsp),
      .o_seq_win_req(o_seq_win_req),
      .i_seq_win_rsp(i_seq_win_rsp),
      .o_lat_win_req(o_lat_win_req),
      .i_lat_win_rsp(i_lat_win_rsp),
      .o_cnt_win_req(o_cnt_win_req),
      .i_cnt_win_rsp(i_cnt_win_rsp),
      .o_cap_win_req(o_cap_win_req),
      .i_cap_win_rsp(i_cap_win_rsp)
  );

  // REGISTER FILE
  assign csr_read  = csr_go && !op_we_r;
  assign csr_write = csr_go && op_we_r;
  assign commit_go = csr_write && (reg_r == REG_CMD) && op_wdata_r[CMD_STREAM_COMMIT];

  vt_regs_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_read          (csr_read),
      .i_write         (csr_write),
      .i_reg           (reg_r),
      .i_running_word  (op_addr_r[4:2]),
      .i_wdata         (op_wdata_r),
      .o_rdata         (csr_rdata),
      .i_tod_stat      (i_tod_stat),
      .i_stream_running(i_stream_running),
      .i_commit_busy   (commit_busy),
      .i_active_bank   (active_bank),
      .i_an_edge_rdata (an_edge_rdata),
      .i_sched_rdata   (sched_rdata),
      .o_tx_reset      (tx_reset),
      .o_rx_reset      (rx_reset),
      .o_tod_ctrl      (o_tod_ctrl),
      .o_stream_cmd    (o_stream_cmd),
      .o_port_ipg      (o_port_ipg),
      .o_an_cfg        (o_an_cfg),
      .o_snapshot      (o_snapshot),
      .o_cnt_clear     (o_cnt_clear),
      .o_rx_state_clear(o_rx_state_clear),
      .o_rx_cnt_clear  (o_rx_cnt_clear)
  );

  // LATENCY HISTOGRAM EDGES
  vt_regs_an u_an (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_write (csr_write && (reg_r == REG_AN_EDGE)),
      .i_commit(csr_write && (reg_r == REG_CMD) && op_wdata_r[CMD_AN_COMMIT]),
      .i_index (op_addr_r[2+:AN_LAT_EDGE_INDEX_W]),
      .i_wdata (op_wdata_r),
      .o_rdata (an_edge_rdata),
      .o_edges (o_lat_edges)
  );

  // OUTPUTS
  // The path resets follow the block reset in the same cycle.
  assign o_tx_rst_n = i_rst_n && !tx_reset;
  assign o_rx_rst_n = i_rst_n && !rx_reset;
  assign o_gen_bank = active_bank;

  // STREAM TABLE
  vt_regs_stream u_stream (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_rst_n      (o_tx_rst_n),
      .i_tx_reset      (tx_reset),
      .i_cache_fill    (i_sched_cache_fill),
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
      .i_we            (csr_write && (reg_r == REG_SCHED)),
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      csr_write && (reg_r == REG_STREAM_CMD) |-> o_tx_rst_n)
  else $error("vt_regs: stream command taken while the transmit path is in reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> o_gen_bank != $past(
      o_gen_bank
  ))
  else $error("vt_regs: commit pulse without a bank flip");

  // The disable term takes the present value of i_rst_n, which a reset
  // released at its last low edge has already raised there. The return of
  // the bank to 0 at the first low edge is kept out by the term on the reset
  // of the cycle before.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (o_gen_bank != $past(
      o_gen_bank
  )) |-> o_commit)
  else $error("vt_regs: bank flip without a commit pulse");

`endif

endmodule
