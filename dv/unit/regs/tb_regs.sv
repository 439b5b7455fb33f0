// Unit testbench of the register block against a register model.
module tb_regs;
  import vt_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int ACCESS_TIMEOUT = 20_000;
  localparam int COPY_BOUND = 1024;
  localparam int FILL_CYCLES = 300;  // scheduler's first table pass after its reset
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int WIN_TPL = 0;
  localparam int WIN_SEQ = 1;
  localparam int WIN_LAT = 2;
  localparam int WIN_CNT = 3;
  localparam int WIN_CAP = 4;
  localparam int WIN_N = 5;

  // ORDER OF THE WRITE HALVES
  localparam int ORDER_AW_FIRST = 0;
  localparam int ORDER_W_FIRST = 1;
  localparam int ORDER_TOGETHER = 2;
  localparam int ORDER_RANDOM = 3;
  localparam int MIX_RESET_LEN[MIX_ENTRIES] = '{64, 128, 256, 512, 888, 1024, 1280, 1518};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  bit abort = 1'b0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // DUT SIGNALS
  logic                         awvalid = 1'b0;
  logic                         awready;
  logic        [          19:0] awaddr = '0;
  logic                         wvalid = 1'b0;
  logic                         wready;
  logic        [          31:0] wdata = '0;
  logic        [           3:0] wstrb = '0;
  logic                         bvalid;
  logic                         bready = 1'b0;
  logic        [           1:0] bresp;
  logic                         arvalid = 1'b0;
  logic                         arready;
  logic        [          19:0] araddr = '0;
  logic                         rvalid;
  logic                         rready = 1'b0;
  logic        [          31:0] rdata;
  logic        [           1:0] rresp;
  logic                         tx_rst_n;
  logic                         rx_rst_n;
  tod_ctrl_t                    tod_ctrl;
  tod_stat_t                    tod_stat;
  stream_cmd_t                  stream_cmd;
  logic                         commit;
  logic                         gen_bank;
  logic        [TX_STREAMS-1:0] stream_running = '0;
  logic                         stream_cmd_ready = 1'b1;
  logic                         sched_fill;
  tbl_req_t                     gen_req = '0;
  tbl_rsp_t                     gen_rsp;
  logic                         release_valid = 1'b0;
  logic                         release_bank = 1'b0;
  tbl_req_t                     bld_req = '0;
  tbl_rsp_t                     bld_rsp;
  logic                         done_valid = 1'b0;
  logic                         done_bank = 1'b0;
  logic        [           7:0] port_ipg;
  an_cfg_t                      an_cfg;
  logic                         rx_state_clear;
  logic                         rx_cnt_clear;
  logic                         snapshot;
  logic                         cnt_clear;
  win_req_t                     win_req                 [WIN_N];
  win_rsp_t                     win_rsp                 [WIN_N];

  mix_cfg_t                     mix;

  vt_regs dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axil_awvalid    (awvalid),
      .o_axil_awready    (awready),
      .i_axil_awaddr     (awaddr),
      .i_axil_awprot     (3'b000),
      .i_axil_wvalid     (wvalid),
      .o_axil_wready     (wready),
      .i_axil_wdata      (wdata),
      .i_axil_wstrb      (wstrb),
      .o_axil_bvalid     (bvalid),
      .i_axil_bready     (bready),
      .o_axil_bresp      (bresp),
      .i_axil_arvalid    (arvalid),
      .o_axil_arready    (arready),
      .i_axil_araddr     (araddr),
      .i_axil_arprot     (3'b000),
      .o_axil_rvalid     (rvalid),
      .i_axil_rready     (rready),
      .o_axil_rdata      (rdata),
      .o_axil_rresp      (rresp),
      .o_tx_rst_n        (tx_rst_n),
      .o_rx_rst_n        (rx_rst_n),
      .o_tod_ctrl        (tod_ctrl),
      .i_tod_stat        (tod_stat),
      .o_stream_cmd      (stream_cmd),
      .i_stream_cmd_ready(stream_cmd_ready),
      .o_commit          (commit),
      .o_gen_bank        (gen_bank),
      .i_sched_cache_fill(sched_fill),
      .i_stream_running  (stream_running),
      .i_gen_tbl_req     (gen_req),
      .o_gen_tbl_rsp     (gen_rsp),
      .i_release_valid   (release_valid),
      .i_release_bank    (release_bank),
      .i_bld_tbl_req     (bld_req),
      .o_bld_tbl_rsp     (bld_rsp),
      .i_bld_done_valid  (done_valid),
      .i_bld_done_bank   (done_bank),
      .o_tpl_win_req     (win_req[WIN_TPL]),
      .i_tpl_win_rsp     (win_rsp[WIN_TPL]),
      .o_port_ipg        (port_ipg),
      .o_an_cfg          (an_cfg),
      .o_rx_state_clear  (rx_state_clear),
      .o_rx_cnt_clear    (rx_cnt_clear),
      .o_seq_win_req     (win_req[WIN_SEQ]),
      .i_seq_win_rsp     (win_rsp[WIN_SEQ]),
      .o_lat_win_req     (win_req[WIN_LAT]),
      .i_lat_win_rsp     (win_rsp[WIN_LAT]),
      .o_snapshot        (snapshot),
      .o_cnt_clear       (cnt_clear),
      .o_cnt_win_req     (win_req[WIN_CNT]),
      .i_cnt_win_rsp     (win_rsp[WIN_CNT]),
      .o_cap_win_req     (win_req[WIN_CAP]),
      .i_cap_win_rsp     (win_rsp[WIN_CAP]),
      .o_mix             (mix),
      .o_abs_skip_sel    (),
      .i_abs_skip_count  (32'd0)
  );

  // STAND-IN VALUES
  function automatic logic [31:0] win_hash(input int kind, input logic [31:0] addr);
    return (addr * 32'h9E37_79B1) ^ (32'(kind) << 28) ^ 32'h1234_5678;
  endfunction

  function automatic logic [31:0] tbl_value(input int row, input int word, input int gen);
    return (32'(gen) << 24) ^ (32'(row) << 8) ^ 32'(word) ^ 32'h0055_0000;
  endfunction

  bit   pps_seen = 1'b0;
  bit   slew_active = 1'b0;
  tod_t pps_time = '{sec: 32'h0000_1234, ns: 32'd999_999_000, frac: 32'hC001_D00D};

  // The live views are simple functions of the cycle, so a latched read can
  // be checked against the value read with it.
  always_comb begin
    tod_stat.now.sec = cycle;
    tod_stat.now.ns = cycle * 3;
    tod_stat.now.frac = ~cycle;
    tod_stat.pps = pps_time;
    tod_stat.pps_seen = pps_seen;
    tod_stat.slew_active = slew_active;
    tod_stat.stime = {cycle[15:0] ^ 16'hA5A5, cycle * 32};
  end

  // REGISTER MODEL
  typedef logic [31:0] tbl_bank_t[int];

  class reg_model;
    localparam int EXT_BASE = 32 * 256;  // extension words after the table's
    logic [31:0] rw[int];
    logic [31:0] tpl[int];
    tbl_bank_t hv[2];  // host view of each bank, indexed by row and word
    bit active;
    an_cfg_t an_active;
    int commits;
    int snapshots;
    int port_clears;
    int state_clears;
    int count_clears;
    int tod_sets;
    int tod_steps;
    int tod_slews;
    stream_cmd_t cmd_q[$];

    function new();
      reset();
    endfunction

    function void reset();
      rw.delete();
      rw[32'h008] = 0;
      rw[32'h018] = 0;
      rw[32'h01C] = 0;
      rw[32'h028] = 12;
      rw[32'h04C] = 2;
      rw[32'h050] = 32'h8F5C_28F4;
      for (int a = 32'h054; a <= 32'h068; a += 4) rw[a] = 0;
      rw[32'h1000] = 0;
      rw[32'h1004] = 9216;
      rw[32'h1008] = 0;
      for (int a = 32'h1040; a <= 32'h1078; a += 4) rw[a] = 0;
      // length mix table: the thesis's frame-size set, weight 1 each
      foreach (MIX_RESET_LEN[i]) begin
        rw[32'h100+4*i] = MIX_RESET_LEN[i];
        rw[32'h120+4*i] = 1;
      end
      tpl.delete();
      hv[0].delete();
      hv[1].delete();
      active = 0;
      an_active = '{first_seq: 0, max_len: 14'd9216, sig_offset: 0};
      commits = 0;
      snapshots = 0;
      port_clears = 0;
      state_clears = 0;
      count_clears = 0;
      tod_sets = 0;
      tod_steps = 0;
      tod_slews = 0;
      cmd_q.delete();
    endfunction

    function logic [31:0] rw_mask(input int addr);
      case (addr)
        32'h008:  return 32'h3;
        32'h01C:  return 32'hFFFF;
        32'h028:  return 32'hFF;
        32'h04C:  return 32'hFF;
        32'h1004: return 32'h3FFF;
        32'h1008: return 32'h3F;
        default: begin
          if (addr >= 32'h100 && addr <= 32'h11C) return 32'h3FFF;
          if (addr >= 32'h120 && addr <= 32'h13C) return 32'hFF;
          return 32'hFFFF_FFFF;
        end
      endcase
    endfunction

    function bit is_ro(input int addr);
      if (addr inside {32'h000, 32'h004, 32'h010, 32'h020, 32'h024, 32'h040, 32'h044, 32'h048,
                       32'h070, 32'h074, 32'h078, 32'h07C})
        return 1;
      if (addr >= 32'h080 && addr <= 32'h09C) return 1;
      return 0;
    endfunction

    function bit is_wo(input int addr);
      return addr inside {32'h00C, 32'h014, 32'h06C};
    endfunction

    function bit tx_held();
      return rw[32'h008][0];
    endfunction

    function bit rx_held();
      return rw[32'h008][1];
    endfunction

    // Capture registers and ring, answered by the window stand-in
    function bit is_cap(input int addr);
      return (addr >= 32'h200 && addr <= 32'h2FF) || (addr >= 32'h80000 && addr <= 32'h8FFFF);
    endfunction

    // Write in acceptance order. Returns the response.
    function logic [1:0] write(input int addr, input logic [31:0] data, input logic [3:0] strb);
      int row;
      int word;
      if (addr[1:0] != 0 || strb != 4'hF) return SLVERR;
      if (addr == 32'h04C && data != 32'd2) return SLVERR;
      if (addr == 32'h064 && ($signed(data) > 32'sh1000_0000 || $signed(data) < -32'sh1000_0000))
        return SLVERR;
      if (rw.exists(addr)) begin
        rw[addr] = data & rw_mask(addr);
        return OKAY;
      end
      if (is_ro(addr)) return SLVERR;
      if (is_cap(addr)) return rx_held() ? SLVERR : OKAY;
      if (addr >= 32'h400 && addr <= 32'h7FC) return SLVERR;
      if (addr >= 32'h40000 && addr <= 32'h7FFFF) return SLVERR;
      if (addr == 32'h107C) return OKAY;
      if (addr >= 32'h20000 && addr <= 32'h3FFFF) begin
        if (tx_held()) return SLVERR;
        tpl[addr-32'h20000] = data;
        return OKAY;
      end
      if (addr >= 32'h8000 && addr <= 32'hFFFF) begin
        row = (addr - 32'h8000) / 128;
        word = ((addr - 32'h8000) % 128) / 4;
        hv[!active][32*row+word] = data;
        return OKAY;
      end
      // stream table extension, kept after the 256 rows of the table
      if (addr >= 32'h10000 && addr <= 32'h17FFF) begin
        row = (addr - 32'h10000) / 128;
        word = ((addr - 32'h10000) % 128) / 4;
        hv[!active][EXT_BASE+32*row+word] = data;
        return OKAY;
      end
      case (addr)
        32'h00C: begin
          if (data[0]) begin
            active = !active;
            hv[!active] = hv[active];
            commits++;
          end
          if (data[1]) begin
            an_active.first_seq = rw[32'h1000];
            an_active.max_len = rw[32'h1004][13:0];
            an_active.sig_offset = rw[32'h1008][5:0];
          end
          snapshots += int'(data[2]);
          port_clears += int'(data[3]);
          state_clears += int'(data[4]);
          count_clears += int'(data[5]);
          return OKAY;
        end
        32'h014: begin
          stream_cmd_t cmd;
          if (tx_held()) return SLVERR;
          cmd.valid = 1;
          cmd.op = stream_op_e'(data[9:8]);
          cmd.all = data[16];
          cmd.stream = data[7:0];
          cmd.start_key = {rw[32'h01C][15:0], rw[32'h018]};
          if (data[9:8] == 2'd1 || data[9:8] == 2'd2) cmd_q.push_back(cmd);
          return OKAY;
        end
        32'h06C: begin
          tod_sets += int'(data[0]);
          tod_steps += int'(data[1]);
          tod_slews += int'(data[2]);
          return OKAY;
        end
        default: return SLVERR;
      endcase
    endfunction

    // Read in acceptance order. Bits outside care are not predicted.
    function void read(input int addr, output logic [31:0] data, output logic [1:0] resp,
                       output logic [31:0] care);
      int row;
      int word;
      data = 0;
      resp = OKAY;
      care = 32'hFFFF_FFFF;
      if (addr[1:0] != 0) begin
        resp = SLVERR;
        return;
      end
      if (rw.exists(addr)) begin
        data = rw[addr];
        return;
      end
      if (addr == 32'h014 && tx_held()) begin
        resp = SLVERR;
        return;
      end
      if (is_wo(addr)) return;
      if (addr >= 32'h080 && addr <= 32'h09C) begin
        data = stream_running[32*((addr-32'h080)/4)+:32];
        return;
      end
      if (addr >= 32'h400 && addr <= 32'h7FC) begin
        data = win_hash(WIN_CNT, addr - 32'h400);
        return;
      end
      if (is_cap(addr)) begin
        if (rx_held()) resp = SLVERR;
        else data = win_hash(WIN_CAP, addr);
        return;
      end
      if (addr >= 32'h40000 && addr <= 32'h7FFFF) begin
        if (rx_held()) begin
          resp = SLVERR;
          return;
        end
        word = ((addr - 32'h40000) % 128) / 4;
        data = win_hash((word < 16 && addr < 32'h60000) ? WIN_SEQ : WIN_LAT, addr - 32'h40000);
        return;
      end
      if (addr == 32'h107C) begin
        data = 0;
        return;
      end
      if (addr >= 32'h20000 && addr <= 32'h3FFFF) begin
        if (tx_held()) begin
          resp = SLVERR;
          return;
        end
        data = tpl.exists(addr - 32'h20000) ? tpl[addr-32'h20000] :
            win_hash(WIN_TPL, addr - 32'h20000);
        return;
      end
      if (addr >= 32'h8000 && addr <= 32'hFFFF) begin
        row  = (addr - 32'h8000) / 128;
        word = ((addr - 32'h8000) % 128) / 4;
        if (hv[!active].exists(32 * row + word)) data = hv[!active][32*row+word];
        else care = 0;
        return;
      end
      if (addr >= 32'h10000 && addr <= 32'h17FFF) begin
        row  = (addr - 32'h10000) / 128;
        word = ((addr - 32'h10000) % 128) / 4;
        if (hv[!active].exists(EXT_BASE + 32 * row + word)) begin
          data = hv[!active][EXT_BASE+32*row+word];
        end else begin
          care = 0;
        end
        return;
      end
      case (addr)
        32'h000: data = 32'h5654_4741;
        32'h004: data = 32'h0001_0001;
        32'h010: begin
          data = {28'd0, active, rw[32'h008][1:0], 1'b0};
          care = 32'hFFFF_FFFE;
        end
        32'h020, 32'h024, 32'h040, 32'h044, 32'h048: care = 0;
        32'h070: data = {30'd0, pps_seen, slew_active};
        32'h074: data = pps_time.sec;
        32'h078: data = pps_time.ns;
        32'h07C: data = pps_time.frac;
        default: begin
          resp = SLVERR;
        end
      endcase
    endfunction
  endclass

  reg_model model = new();

  // MONITOR
  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
    logic [31:0] care;
    int          addr;
  } exp_t;

  exp_t exp_b_q[$];
  exp_t exp_r_q[$];
  bit mon_aw_have = 0;
  bit mon_w_have = 0;
  logic [19:0] mon_aw_addr;
  logic [31:0] mon_w_data;
  logic [3:0] mon_w_strb;
  int seen_commits = 0;
  int seen_snapshots = 0;
  int seen_port_clears = 0;
  int seen_state_clears = 0;
  int seen_count_clears = 0;
  int seen_tod_sets = 0;
  int seen_tod_steps = 0;
  int seen_tod_slews = 0;
  int accesses = 0;
  int slverrs = 0;
  bit stream_cmd_ready_last = 1'b1;
  bit stream_cmd_ready_low_check = 1'b0;

  task automatic check_outputs();
    if (port_ipg != model.rw[32'h028][7:0]) fail("PORT_IPG output differs from the model");
    if (an_cfg != model.an_active) fail("analyzer configuration differs from the model");
    if (tod_ctrl.inc_ns != model.rw[32'h04C][7:0] || tod_ctrl.inc_frac != model.rw[32'h050] ||
        tod_ctrl.set_sec != model.rw[32'h054] || tod_ctrl.set_ns != model.rw[32'h058] ||
        tod_ctrl.step_sec != model.rw[32'h05C] || tod_ctrl.step_ns != model.rw[32'h060] ||
        tod_ctrl.slew_frac != model.rw[32'h064] || tod_ctrl.slew_cycles != model.rw[32'h068])
      fail("time-of-day control fields differ from the model");
    if (tx_rst_n != !model.tx_held() || rx_rst_n != !model.rx_held())
      fail("path resets differ from CTRL");
    if (gen_bank != model.active) fail("active bank differs from the model");
    if (seen_commits != model.commits || seen_snapshots != model.snapshots ||
        seen_port_clears != model.port_clears || seen_state_clears != model.state_clears ||
        seen_count_clears != model.count_clears)
      fail($sformatf(
           "command pulse counts differ: commit %0d/%0d snapshot %0d/%0d clear %0d/%0d %0d/%0d %0d/%0d",
           seen_commits,
           model.commits,
           seen_snapshots,
           model.snapshots,
           seen_port_clears,
           model.port_clears,
           seen_state_clears,
           model.state_clears,
           seen_count_clears,
           model.count_clears
           ));
    if (seen_tod_sets != model.tod_sets || seen_tod_steps != model.tod_steps ||
        seen_tod_slews != model.tod_slews)
      fail("time-of-day command pulse counts differ from the model");
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_b_q.delete();
      exp_r_q.delete();
      mon_aw_have = 0;
      mon_w_have  = 0;
      model.reset();
      seen_commits = 0;
      seen_snapshots = 0;
      seen_port_clears = 0;
      seen_state_clears = 0;
      seen_count_clears = 0;
      seen_tod_sets = 0;
      seen_tod_steps = 0;
      seen_tod_slews = 0;
      if (awready || wready || arready || bvalid || rvalid)
        fail("AXI ready or valid high during the block reset");
      if (tx_rst_n || rx_rst_n) fail("path reset released during the block reset");
    end else begin
      // Ready stays low from acceptance until the response is taken
      if (awready && mon_aw_have) fail("awready high with a write address held");
      if (wready && mon_w_have) fail("wready high with write data held");
      if (arready && exp_r_q.size() != 0) fail("arready high with a read in progress");

      // Pulses
      seen_commits += int'(commit);
      seen_snapshots += int'(snapshot);
      seen_port_clears += int'(cnt_clear);
      seen_state_clears += int'(rx_state_clear);
      seen_count_clears += int'(rx_cnt_clear);
      seen_tod_sets += int'(tod_ctrl.set);
      seen_tod_steps += int'(tod_ctrl.step);
      seen_tod_slews += int'(tod_ctrl.slew);
      if (tod_ctrl.set || tod_ctrl.step || tod_ctrl.slew) check_outputs_tod();
      if (stream_cmd.valid && stream_cmd_ready_low_check && !stream_cmd_ready_last)
        fail("stream command issued after a cycle with the queue full");
      stream_cmd_ready_last = stream_cmd_ready;
      if (stream_cmd.valid) begin
        if (model.cmd_q.size() == 0) begin
          fail("unexpected stream command");
        end else begin
          stream_cmd_t exp_cmd;
          exp_cmd = model.cmd_q.pop_front();
          if (stream_cmd != exp_cmd)
            fail($sformatf("stream command %p, expected %p", stream_cmd, exp_cmd));
        end
      end

      // Write channel, then a read accepted in the same cycle
      if (awvalid && awready) begin
        if (mon_aw_have) fail("write address accepted twice");
        mon_aw_have = 1;
        mon_aw_addr = awaddr;
      end
      if (wvalid && wready) begin
        if (mon_w_have) fail("write data accepted twice");
        mon_w_have = 1;
        mon_w_data = wdata;
        mon_w_strb = wstrb;
      end
      if (mon_aw_have && mon_w_have && (awvalid && awready || wvalid && wready)) begin
        exp_t e;
        e.resp = model.write(int'(mon_aw_addr), mon_w_data, mon_w_strb);
        e.addr = int'(mon_aw_addr);
        exp_b_q.push_back(e);
        accesses++;
      end
      if (arvalid && arready) begin
        exp_t e;
        model.read(int'(araddr), e.data, e.resp, e.care);
        e.addr = int'(araddr);
        exp_r_q.push_back(e);
        accesses++;
      end

      if (bvalid && bready) begin
        if (exp_b_q.size() == 0) begin
          fail("write response without a write");
        end else begin
          exp_t e;
          e = exp_b_q.pop_front();
          if (bresp != e.resp)
            fail($sformatf("write 0x%05h resp %0d, expected %0d", e.addr, bresp, e.resp));
          slverrs += int'(bresp == SLVERR);
          mon_aw_have = 0;
          mon_w_have  = 0;
          check_outputs();
        end
      end
      if (rvalid && rready) begin
        if (exp_r_q.size() == 0) begin
          fail("read response without a read");
        end else begin
          exp_t e;
          e = exp_r_q.pop_front();
          if (rresp != e.resp)
            fail($sformatf("read 0x%05h resp %0d, expected %0d", e.addr, rresp, e.resp));
          else if (((rdata ^ e.data) & e.care) != 0)
            fail($sformatf("read 0x%05h data 0x%08h, expected 0x%08h", e.addr, rdata, e.data));
          slverrs += int'(rresp == SLVERR);
        end
      end

    end
  end

  task automatic check_outputs_tod();
    if (tod_ctrl.set_sec != model.rw[32'h054] || tod_ctrl.set_ns != model.rw[32'h058] ||
        tod_ctrl.step_sec != model.rw[32'h05C] || tod_ctrl.step_ns != model.rw[32'h060] ||
        tod_ctrl.slew_frac != model.rw[32'h064] || tod_ctrl.slew_cycles != model.rw[32'h068])
      fail("time-of-day command fields differ from the model");
  endtask

  // WINDOW STAND-INS
  // Each answers after a random number of cycles. The template stand-in keeps
  // its own memory, written only by requests that reach it.
  int win_lat_max = 4;
  int win_requests[WIN_N] = '{0, 0, 0, 0, 0};
  logic [31:0] tpl_mem[int];

  for (genvar w = 0; w < WIN_N; w++) begin : g_win
    int wait_left = 0;
    bit busy = 0;
    win_req_t held;

    always @(posedge clk) begin
      if (!rst_n) begin
        win_rsp[w] <= '0;
        busy = 0;
        if (w == WIN_TPL) tpl_mem.delete();
      end else begin
        win_rsp[w].ack <= 1'b0;
        if (busy && (win_req[w] != held))
          fail($sformatf("window %0d request changed before ack", w));
        if (win_req[w].valid && !win_rsp[w].ack) begin
          if (!busy) begin
            busy = 1;
            held = win_req[w];
            wait_left = $urandom_range(0, win_lat_max);
            win_requests[w]++;
            if (w == WIN_SEQ && win_req[w].addr[6])
              fail("result word 16-31 sent to the sequence window");
            if (w == WIN_LAT && !win_req[w].addr[6] && !win_req[w].addr[17])
              fail("result word 0-15 sent to the latency window");
            if (w != WIN_TPL && w != WIN_CAP && win_req[w].we)
              fail("write request to a read-only window");
          end
          if (wait_left == 0) begin
            busy = 0;
            win_rsp[w].ack <= 1'b1;
            win_rsp[w].err <= 1'b0;
            if (w == WIN_TPL) begin
              if (win_req[w].we) begin
                tpl_mem[int'(win_req[w].addr)] = win_req[w].wdata;
                win_rsp[w].rdata <= 'x;
              end else begin
                win_rsp[w].rdata <= tpl_mem.exists(int'(win_req[w].addr)) ?
                    tpl_mem[int'(win_req[w].addr)] : win_hash(WIN_TPL, 32'(win_req[w].addr));
              end
            end else begin
              win_rsp[w].rdata <= win_hash(w, 32'(win_req[w].addr));
            end
          end else begin
            wait_left--;
          end
        end
      end
    end
  end

  // TABLE CONSUMERS
  // Each requests every cycle when enabled and checks the row against the
  // banks as they were when the active bank last flipped. The builder stand-in
  // reads the bank of its oldest frame in flight, so its reads of the old bank
  // until the drain must see the rows from before the flip.
  tbl_bank_t cv[2];
  tbl_bank_t cv_prev[2];
  bit inflight_q[$];
  int bld_old_reads = 0;
  bit gen_en = 0;
  bit bld_en = 0;
  int forced_row = -1;
  int gen_reads = 0;
  int bld_reads = 0;
  int bld_other_bank = 0;

  typedef struct {
    int unsigned due;
    int          row;
    bit          bank;
    bit          check;
    logic [31:0] data[16];
    bit          valid[16];
  } tbl_exp_t;

  tbl_exp_t gen_q[$];
  tbl_exp_t bld_q[$];
  int gen_wait = 0;
  int bld_wait = 0;
  int max_wait = 0;

  function automatic tbl_exp_t tbl_expect(input int row, input bit bank, input int part,
                                          input bit prev);
    tbl_exp_t  e;
    tbl_bank_t view;
    view = prev ? cv_prev[bank] : cv[bank];
    e.due = cycle + TBL_RD_LAT;
    e.row = row;
    e.bank = bank;
    e.check = 1;
    for (int i = 0; i < 16; i++) begin
      e.valid[i] = view.exists(32 * row + 16 * part + i);
      e.data[i]  = e.valid[i] ? view[32*row+16*part+i] : '0;
    end
    return e;
  endfunction

  task automatic tbl_check(input string name, input tbl_rsp_t rsp, ref tbl_exp_t q[$]);
    if (rsp.rvalid) begin
      if (q.size() == 0) begin
        fail({name, ": read data without a grant"});
      end else begin
        tbl_exp_t e;
        e = q.pop_front();
        if (e.due != cycle) fail($sformatf("%s: read data %0d cycles late", name, cycle - e.due));
        if (rsp.bank != e.bank)
          fail($sformatf("%s: bank %0d, expected %0d", name, rsp.bank, e.bank));
        if (e.check) begin
          for (int i = 0; i < 16; i++) begin
            if (e.valid[i] && rsp.rdata[32*i+:32] !== e.data[i])
              fail($sformatf(
                   "%s: row %0d bank %0d word %0d is 0x%08h, expected 0x%08h",
                   name,
                   e.row,
                   e.bank,
                   i,
                   rsp.rdata[32*i+:32],
                   e.data[i]
                   ));
          end
        end
      end
    end else if (q.size() != 0 && q[0].due == cycle) begin
      fail({name, ": read data missing"});
      void'(q.pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_req <= '0;
      bld_req <= '0;
      gen_q.delete();
      bld_q.delete();
      gen_wait = 0;
      bld_wait = 0;
      cv[0].delete();
      cv[1].delete();
      cv_prev[0].delete();
      cv_prev[1].delete();
    end else begin
      if (commit) begin
        cv_prev[0] = cv[0];
        cv_prev[1] = cv[1];
        cv[0] = model.hv[0];
        cv[1] = model.hv[1];
      end

      tbl_check("generator port", gen_rsp, gen_q);
      tbl_check("builder port", bld_rsp, bld_q);

      // A request is taken where ready is set for its bank. Ready is low
      // while CTRL holds the transmit path, and the consumers here keep their
      // requests through it.
      if (rst_n && !tx_rst_n && (gen_rsp.ready != '0 || bld_rsp.ready != '0))
        fail("table port ready while the transmit path is held");
      if (gen_rsp.ready[0] != gen_rsp.ready[1])
        fail("generator port ready differs between the banks");
      if (!tx_rst_n) begin
        gen_wait = 0;
        bld_wait = 0;
      end

      // Generator part, active bank
      if (gen_req.req && gen_rsp.ready[gen_req.bank]) begin
        gen_q.push_back(tbl_expect(int'(gen_req.row), gen_bank, 0, 0));
        gen_reads++;
        gen_wait = 0;
      end else if (gen_req.req && tx_rst_n) begin
        gen_wait++;
        if (gen_wait > max_wait) max_wait = gen_wait;
        if (gen_wait > 1) fail("generator port waited more than one cycle");
      end
      if (gen_en && tx_rst_n) begin
        if (!gen_req.req || gen_rsp.ready[gen_req.bank]) begin
          gen_req.req  <= 1'b1;
          gen_req.row  <= (forced_row >= 0) ? 8'(forced_row) : 8'($urandom);
          gen_req.bank <= 1'($urandom);
        end
      end else if (!gen_req.req || gen_rsp.ready[gen_req.bank]) begin
        gen_req.req <= 1'b0;
      end

      // Builder part, named bank
      if (bld_req.req && bld_rsp.ready[bld_req.bank]) begin
        tbl_exp_t e;
        bit old_in_flight;
        old_in_flight = 0;
        foreach (inflight_q[i]) if (inflight_q[i] == bld_req.bank) old_in_flight = 1;
        e = tbl_expect(int'(bld_req.row), bld_req.bank, 1, bld_req.bank != gen_bank);
        e.check = (bld_req.bank == gen_bank) || old_in_flight;
        bld_other_bank += int'(!e.check);
        bld_old_reads += int'(bld_req.bank != gen_bank && old_in_flight);
        bld_q.push_back(e);
        bld_reads++;
        bld_wait = 0;
      end else if (bld_req.req && tx_rst_n) begin
        bld_wait++;
        if (bld_wait > 1 && bld_req.bank == gen_bank)
          fail("builder port waited more than one cycle");
      end
      if (bld_en && tx_rst_n) begin
        if (!bld_req.req || bld_rsp.ready[bld_req.bank]) begin
          bld_req.req  <= 1'b1;
          bld_req.row  <= (forced_row >= 0) ? 8'(forced_row) : 8'($urandom);
          bld_req.bank <= (inflight_q.size() != 0) ? inflight_q[0] : gen_bank;
        end
      end else if (!bld_req.req || bld_rsp.ready[bld_req.bank]) begin
        bld_req.req <= 1'b0;
      end
    end
  end

  // FRAMES IN FLIGHT
  // Released frames carry the active bank and finish at random. A path reset
  // discards them.
  bit rel_en = 0;
  int rel_pct = 30;
  int done_pct = 30;
  bit done_hold = 0;
  bit rel_once = 0;

  always @(posedge clk) begin
    release_valid <= 1'b0;
    done_valid <= 1'b0;
    if (!tx_rst_n) begin
      inflight_q.delete();
    end else begin
      if (release_valid) inflight_q.push_back(release_bank);
      if (rel_once || rel_en && $urandom_range(0, 99) < rel_pct) begin
        rel_once = 0;
        release_valid <= 1'b1;
        release_bank  <= gen_bank;
      end
      if (!done_hold && inflight_q.size() != 0 && $urandom_range(0, 99) < done_pct) begin
        done_valid <= 1'b1;
        done_bank  <= inflight_q.pop_front();
      end
    end
  end

  // AXI DRIVER
  // Valids come after random delays and the response ready stalls at random.
  int stall_pct = 30;

  task automatic axi_write_at(input logic [19:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input int aw_delay, input int w_delay,
                              output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int t = 0;
    int unsigned start = cycle;
    resp = 2'bxx;
    forever begin
      if (!aw_done && t >= aw_delay) begin
        awvalid <= 1'b1;
        awaddr  <= addr;
      end
      if (!w_done && t >= w_delay) begin
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
      end
      bready <= ($urandom_range(0, 99) >= stall_pct);
      @(posedge clk);
      if (abort) begin
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        bready  <= 1'b0;
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (bvalid && bready) begin
        resp = bresp;
        bready <= 1'b0;
        return;
      end
      if (cycle - start > ACCESS_TIMEOUT) begin
        fail($sformatf("write to 0x%05h timed out", addr));
        return;
      end
      t++;
    end
  endtask

  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int order = ORDER_RANDOM);
    logic [1:0] resp;
    int first;
    int second;
    int kind;
    first  = $urandom_range(0, 2);
    second = first + $urandom_range(1, 3);
    kind   = (order == ORDER_RANDOM) ? $urandom_range(0, 2) : order;
    case (kind)
      ORDER_AW_FIRST: axi_write_at(addr, data, strb, first, second, resp);
      ORDER_W_FIRST:  axi_write_at(addr, data, strb, second, first, resp);
      default:        axi_write_at(addr, data, strb, first, first, resp);
    endcase
  endtask

  task automatic axi_read_at(input logic [19:0] addr, input int ar_delay, output logic [31:0] data,
                             output logic [1:0] resp);
    bit ar_done = 0;
    int t = 0;
    int unsigned start = cycle;
    data = 'x;
    resp = 2'bxx;
    forever begin
      if (!ar_done && t >= ar_delay) begin
        arvalid <= 1'b1;
        araddr  <= addr;
      end
      rready <= ($urandom_range(0, 99) >= stall_pct);
      @(posedge clk);
      if (abort) begin
        arvalid <= 1'b0;
        rready  <= 1'b0;
        return;
      end
      if (arvalid && arready) begin
        ar_done = 1;
        arvalid <= 1'b0;
      end
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        rready <= 1'b0;
        return;
      end
      if (cycle - start > ACCESS_TIMEOUT) begin
        fail($sformatf("read of 0x%05h timed out", addr));
        return;
      end
      t++;
    end
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read_at(addr, $urandom_range(0, 2), data, resp);
  endtask

  task automatic read_resp(input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    axi_read_at(addr, $urandom_range(0, 2), data, resp);
  endtask

  task automatic write_resp(input logic [19:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    axi_write_at(addr, data, 4'hF, 0, 0, resp);
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic expect_eq(input string what, input logic [31:0] seen, input logic [31:0] exp);
    if (seen !== exp) fail($sformatf("%s: 0x%08h, expected 0x%08h", what, seen, exp));
  endtask

  task automatic wait_not_busy();
    int unsigned start = cycle;
    while (dut.commit_busy) begin
      @(posedge clk);
      if (cycle - start > ACCESS_TIMEOUT) begin
        fail("commit busy did not clear");
        return;
      end
    end
  endtask

  // DIRECTED TESTS
  localparam int CSR_LIST_N = 37;
  localparam int CSR_LIST[CSR_LIST_N] = '{
      32'h000,
      32'h004,
      32'h008,
      32'h00C,
      32'h010,
      32'h014,
      32'h018,
      32'h01C,
      32'h020,
      32'h024,
      32'h028,
      32'h040,
      32'h044,
      32'h048,
      32'h04C,
      32'h050,
      32'h054,
      32'h058,
      32'h05C,
      32'h060,
      32'h064,
      32'h068,
      32'h06C,
      32'h070,
      32'h074,
      32'h078,
      32'h07C,
      32'h080,
      32'h084,
      32'h088,
      32'h08C,
      32'h090,
      32'h094,
      32'h098,
      32'h09C,
      32'h1000,
      32'h1004
  };

  task automatic test_reset_values();
    logic [31:0] data;
    $display("[%0d] reset values", cycle);
    for (int i = 0; i < CSR_LIST_N; i++) axi_read(20'(CSR_LIST[i]), data);
    axi_read(20'h1008, data);
    axi_read(20'h000, data);
    expect_eq("ID", data, 32'h5654_4741);
    axi_read(20'h004, data);
    expect_eq("VERSION", data, 32'h0001_0001);
    axi_read(20'h028, data);
    expect_eq("PORT_IPG reset", data, 32'd12);
    axi_read(20'h050, data);
    expect_eq("TOD_INC_FRAC reset", data, 32'h8F5C_28F4);
    axi_read(20'h1004, data);
    expect_eq("AN_MAX_LEN reset", data, 32'd9216);
    expect_eq("analyzer max length output", 32'(an_cfg.max_len), 32'd9216);
    expect_eq("port gap output", 32'(port_ipg), 32'd12);
    expect_eq("increment output", 32'(tod_ctrl.inc_ns), 32'd2);
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    int addr;
    $display("[%0d] access types", cycle);
    for (int i = 0; i < CSR_LIST_N + 1; i++) begin
      addr = (i == CSR_LIST_N) ? 32'h1008 : CSR_LIST[i];
      if (addr == 32'h008 || addr == 32'h00C || addr == 32'h014 || addr == 32'h06C) continue;
      axi_write(20'(addr), 32'hFFFF_FFFF);
      axi_read(20'(addr), data);
      axi_write(20'(addr), 32'h0000_0000);
      axi_read(20'(addr), data);
      axi_write(20'(addr), $urandom);
      axi_read(20'(addr), data);
    end

    // Write-only locations read as zero
    axi_read(20'h00C, data);
    expect_eq("CMD read", data, 0);
    axi_read(20'h014, data);
    expect_eq("STREAM_CMD read", data, 0);
    axi_read(20'h06C, data);
    expect_eq("TOD_CMD read", data, 0);

    // CTRL bits and the status view of them
    axi_write(20'h008, 32'hFFFF_FFFC);
    axi_read(20'h008, data);
    axi_write(20'h008, 32'h3);
    axi_read(20'h010, data);
    expect_eq("STATUS with both paths held", data & 32'h6, 32'h6);
    axi_write(20'h008, 32'h0);
    axi_read(20'h010, data);
  endtask

  task automatic test_slverr();
    logic [1:0] resp;
    logic [31:0] data;
    int unmapped[$] = '{
        32'h02C,
        32'h03C,
        32'h0A0,
        32'h3FC,
        32'hFFC,
        32'h100C,
        32'h1010,
        32'h1FFC,
        32'h2000,
        32'h7FFC,
        32'h18000,
        32'h1FFFC,
        32'h90000,
        32'hFFFFC
    };
    $display("[%0d] error responses", cycle);
    foreach (unmapped[i]) begin
      write_resp(20'(unmapped[i]), 32'hDEAD_BEEF, resp);
      expect_eq("unmapped write", 32'(resp), 32'(SLVERR));
      read_resp(20'(unmapped[i]), data, resp);
      expect_eq("unmapped read", 32'(resp), 32'(SLVERR));
      expect_eq("unmapped read data", data, 0);
    end

    // Misaligned and partial strobes change nothing
    for (int off = 1; off < 4; off++) begin
      axi_write(20'(32'h018 + off), 32'h1111_1111);
      axi_read(20'(32'h018 + off), data);
      axi_write(20'(32'h8000 + off), 32'h1111_1111);
      axi_write(20'(32'h20000 + off), 32'h1111_1111);
    end
    for (int strb = 0; strb < 15; strb++) begin
      axi_write(20'h018, $urandom, 4'(strb));
      axi_write(20'h8004, $urandom, 4'(strb));
      axi_write(20'h20004, $urandom, 4'(strb));
    end
    axi_read(20'h018, data);

    // Read-only locations and windows
    axi_write(20'h000, 32'h0);
    axi_write(20'h010, 32'hF);
    axi_write(20'h020, 32'h0);
    axi_write(20'h080, 32'hFFFF_FFFF);
    axi_write(20'h404, 32'h0);
    axi_write(20'h40000, 32'h0);
    axi_write(20'h5FFFC, 32'h0);
    if (win_requests[WIN_TPL] != 0 || win_requests[WIN_SEQ] != 0 || win_requests[WIN_LAT] != 0 || win_requests[WIN_CNT] != 0)
      fail("a rejected access reached a window");
  endtask

  // TOD_INC_NS takes only 2, and a refused write leaves it as it was
  task automatic test_inc_ns();
    logic [ 1:0] resp;
    logic [31:0] data;
    logic [31:0] refused[4] = '{32'd0, 32'd1, 32'd3, 32'hFFFF_FFFF};
    $display("[%0d] increment nanoseconds", cycle);
    foreach (refused[i]) begin
      write_resp(20'h04C, refused[i], resp);
      expect_eq($sformatf("TOD_INC_NS write of 0x%08h", refused[i]), 32'(resp), 32'(SLVERR));
      axi_read(20'h04C, data);
      expect_eq("TOD_INC_NS after a refused write", data, 32'd2);
      expect_eq("increment output after a refused write", 32'(tod_ctrl.inc_ns), 32'd2);
    end
    write_resp(20'h04C, 32'd2, resp);
    expect_eq("TOD_INC_NS write of 2", 32'(resp), 32'(OKAY));
    axi_read(20'h04C, data);
    expect_eq("TOD_INC_NS after a write of 2", data, 32'd2);
  endtask

  // TOD_SLEW_FRAC takes at most 2^28 either way
  task automatic test_slew_range();
    logic [ 1:0] resp;
    logic [31:0] data;
    logic [31:0] refused [4] = '{32'h1000_0001, 32'hEFFF_FFFF, 32'h7FFF_FFFF, 32'h8000_0000};
    logic [31:0] accepted[3] = '{32'h1000_0000, 32'hF000_0000, 32'h0000_0001};
    $display("[%0d] slew range", cycle);
    write_resp(20'h064, 32'h0000_1234, resp);
    expect_eq("TOD_SLEW_FRAC write of 0x00001234", 32'(resp), 32'(OKAY));
    foreach (refused[i]) begin
      write_resp(20'h064, refused[i], resp);
      expect_eq($sformatf("TOD_SLEW_FRAC write of 0x%08h", refused[i]), 32'(resp), 32'(SLVERR));
      axi_read(20'h064, data);
      expect_eq("TOD_SLEW_FRAC after a refused write", data, 32'h0000_1234);
    end
    foreach (accepted[i]) begin
      write_resp(20'h064, accepted[i], resp);
      expect_eq($sformatf("TOD_SLEW_FRAC write of 0x%08h", accepted[i]), 32'(resp), 32'(OKAY));
      axi_read(20'h064, data);
      expect_eq("TOD_SLEW_FRAC after an accepted write", data, accepted[i]);
    end
  endtask

  task automatic test_live_views();
    logic [31:0] sec;
    logic [31:0] ns;
    logic [31:0] frac;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] data;
    $display("[%0d] live views and latches", cycle);
    for (int i = 0; i < 8; i++) begin
      axi_read(20'h040, sec);
      idle($urandom_range(0, 5));
      axi_read(20'h044, ns);
      axi_read(20'h048, frac);
      expect_eq("TOD_NS latched with TOD_SEC", ns, sec * 3);
      expect_eq("TOD_FRAC latched with TOD_SEC", frac, ~sec);
      axi_read(20'h020, lo);
      idle($urandom_range(0, 5));
      axi_read(20'h024, hi);
      expect_eq("STIME_HI latched with STIME_LO", hi, {16'd0, lo[20:5] ^ 16'hA5A5});
    end

    stream_running = {8{$urandom}};
    pps_seen = 1;
    slew_active = 1;
    pps_time = '{sec: $urandom, ns: $urandom_range(0, 999_999_999), frac: $urandom};
    idle(2);
    for (int a = 32'h070; a <= 32'h09C; a += 4) axi_read(20'(a), data);
    slew_active = 0;
    idle(2);
    axi_read(20'h070, data);
    expect_eq("TOD_STATUS", data, 32'h2);
  endtask

  task automatic test_windows();
    logic [31:0] data;
    int addr;
    $display("[%0d] memory windows", cycle);
    for (int lat = 0; lat <= 6; lat += 3) begin
      win_lat_max = lat;
      for (int i = 0; i < 12; i++) begin
        addr = 32'h20000 + 4 * $urandom_range(0, 32767);
        axi_write(20'(addr), $urandom);
        axi_read(20'(addr), data);
        axi_read(20'(32'h20000 + 4 * $urandom_range(0, 32767)), data);
        axi_read(20'(32'h40000 + 4 * $urandom_range(0, 32767)), data);
        axi_read(20'(32'h400 + 4 * $urandom_range(0, 255)), data);
      end
    end
    axi_read(20'h3FFFC, data);
    axi_read(20'h5FFFC, data);
    axi_read(20'h40000, data);
    axi_read(20'h47C, data);
    for (int w = 0; w < 32; w++) axi_read(20'(32'h40000 + 128 * 1023 + 4 * w), data);
    win_lat_max = 4;
  endtask

  // A read and a write started at chosen cycles. The model orders them by
  // acceptance and the returned value is also checked here.
  task automatic ordering_case(input int aw_delay, input int w_delay, input int ar_delay,
                               input bit expect_new);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [1:0] wresp;
    logic [1:0] rresp_seen;
    int saved_stall = stall_pct;
    axi_read(20'h018, old_value);
    new_value = old_value ^ 32'h5A5A_0001;
    stall_pct = 0;
    idle(2);
    fork
      axi_write_at(20'h018, new_value, 4'hF, aw_delay, w_delay, wresp);
      axi_read_at(20'h018, ar_delay, data, rresp_seen);
    join
    stall_pct = saved_stall;
    expect_eq($sformatf("ordering aw %0d w %0d ar %0d", aw_delay, w_delay, ar_delay), data,
              expect_new ? new_value : old_value);
  endtask

  task automatic test_ordering();
    $display("[%0d] ordering", cycle);
    ordering_case(0, 0, 0, 1);
    ordering_case(0, 2, 2, 1);
    ordering_case(2, 0, 2, 1);
    ordering_case(0, 2, 1, 0);
    ordering_case(2, 0, 1, 0);
    ordering_case(1, 1, 0, 0);
    ordering_case(0, 1, 3, 1);
  endtask

  task automatic test_commands();
    logic [31:0] data;
    an_cfg_t an_before;
    $display("[%0d] commands", cycle);
    axi_write(20'h018, 32'hCAFE_0010);
    axi_write(20'h01C, 32'h0000_BEEF);
    axi_write(20'h014, 32'h0000_0105);
    axi_write(20'h014, 32'h0001_0200);
    axi_write(20'h014, 32'h0000_0007);
    axi_write(20'h014, 32'h0000_0363);
    for (int i = 0; i < 6; i++) begin
      axi_write(20'h018, $urandom);
      axi_write(20'h014, $urandom & 32'h0001_03FF);
    end

    for (int a = 32'h054; a <= 32'h068; a += 4) axi_write(20'(a), $urandom);
    for (int bits = 1; bits < 8; bits++) axi_write(20'h06C, 32'(bits));

    // Analyzer shadow and active copies
    an_before = an_cfg;
    axi_write(20'h1000, 32'h1234_5678);
    axi_write(20'h1004, 32'h0000_05EE);
    axi_write(20'h1008, 32'h0000_0021);
    if (an_cfg != an_before) fail("analyzer configuration changed before AN_COMMIT");
    axi_read(20'h1000, data);
    axi_write(20'h00C, 32'h2);
    expect_eq("active first sequence", an_cfg.first_seq, 32'h1234_5678);
    expect_eq("active max length", 32'(an_cfg.max_len), 32'h5EE);
    expect_eq("active signature offset", 32'(an_cfg.sig_offset), 32'h21);

    for (int bits = 4; bits < 64; bits += 4) axi_write(20'h00C, 32'(bits));
    axi_write(20'h00C, 32'h3C);
    axi_write(20'h00C, 32'h0);
  endtask

  // Length mix table: reset values, shadow writes and the switch at a commit.
  task automatic test_mix();
    logic     [31:0] data;
    mix_cfg_t        mix_before;
    $display("[%0d] length mix table", cycle);
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      axi_read(20'(32'h100 + 4 * i), data);
      expect_eq($sformatf("MIX_LEN_%0d after reset", i), data, MIX_RESET_LEN[i]);
      expect_eq($sformatf("active mix length %0d after reset", i), 32'(mix.len[i]),
                MIX_RESET_LEN[i]);
      axi_read(20'(32'h120 + 4 * i), data);
      expect_eq($sformatf("MIX_WEIGHT_%0d after reset", i), data, 1);
      expect_eq($sformatf("active mix weight %0d after reset", i), 32'(mix.weight[i]), 1);
    end
    mix_before = mix;
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      axi_write(20'(32'h100 + 4 * i), 32'hFFFF_C000 | 32'(100 * i + 70));
      axi_write(20'(32'h120 + 4 * i), 32'hFFFF_FF00 | 32'(7 * i));
    end
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      axi_read(20'(32'h100 + 4 * i), data);
      expect_eq($sformatf("MIX_LEN_%0d shadow", i), data, 100 * i + 70);
      axi_read(20'(32'h120 + 4 * i), data);
      expect_eq($sformatf("MIX_WEIGHT_%0d shadow", i), data, 7 * i);
    end
    if (mix != mix_before) fail("mix table changed before STREAM_COMMIT");
    wait_not_busy();
    axi_write(20'h00C, 32'h1);
    wait_not_busy();
    for (int i = 0; i < MIX_ENTRIES; i++) begin
      expect_eq($sformatf("active mix length %0d", i), 32'(mix.len[i]), 100 * i + 70);
      expect_eq($sformatf("active mix weight %0d", i), 32'(mix.weight[i]), 7 * i);
    end
  endtask

  // Writes every row of the shadow bank with values of one generation.
  task automatic fill_table(input int gen, input int words[$]);
    foreach (words[i]) begin
      for (int row = 0; row < TX_STREAMS; row++)
      axi_write(20'(32'h8000 + 128 * row + 4 * words[i]), tbl_value(row, words[i], gen));
    end
  endtask

  task automatic test_commit_busy();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned drained_at;
    int unsigned write_done_at;
    int unsigned busy_clear_at;
    $display("[%0d] commit busy", cycle);
    gen_en = 1;
    bld_en = 1;

    // Both banks hold known words
    fill_table(1, '{0, 9, 16, 31});
    axi_write(20'h00C, 32'h1);
    wait_not_busy();
    fill_table(2, '{0, 9, 16, 31});
    axi_write(20'h00C, 32'h1);
    wait_not_busy();
    for (int row = 0; row < 8; row++) axi_read(20'(32'h8000 + 128 * row), data);

    // Frames of the old bank hold the commit busy, and a table write waits
    done_hold = 1;
    rel_en = 1;
    idle(40);
    rel_en = 0;
    idle(2);
    if (inflight_q.size() == 0) fail("no frame in flight for the commit test");
    axi_write(20'h00C, 32'h1);
    axi_read(20'h010, data);
    expect_eq("COMMIT_BUSY after the commit", data & 32'h1, 32'h1);
    fork
      begin
        axi_write_at(20'h8000 + 128 * 7 + 4 * 9, 32'h7777_0009, 4'hF, 0, 0, resp);
        write_done_at = cycle;
      end
      begin
        idle(300);
        if (!dut.commit_busy) fail("COMMIT_BUSY cleared with frames of the old bank in flight");
        done_hold = 0;
        while (inflight_q.size() != 0) @(posedge clk);
        drained_at = cycle;
        while (dut.commit_busy) @(posedge clk);
        busy_clear_at = cycle;
      end
    join
    if (busy_clear_at - drained_at > COPY_BOUND)
      fail($sformatf("copy took %0d cycles after the drain", busy_clear_at - drained_at));
    if (write_done_at < busy_clear_at) fail("table write answered while COMMIT_BUSY was set");
    $display("[%0d] copy ended %0d cycles after the drain", cycle, busy_clear_at - drained_at);

    // Back-to-back commits
    axi_write(20'h00C, 32'h1);
    axi_write(20'h00C, 32'h1);
    axi_read(20'h010, data);
    wait_not_busy();
    axi_read(20'h010, data);
    expect_eq("COMMIT_BUSY after the copy", data & 32'h1, 32'h0);
  endtask

  // A host write to the last row and a second commit issued as soon as the
  // first commit is answered. Releasing the write before the copy ends would
  // lose it or bring back old rows.
  task automatic test_high_row();
    logic [31:0] data;
    $display("[%0d] high row write between commits", cycle);
    gen_en = 1;
    bld_en = 1;
    wait_not_busy();
    fill_table(3, '{0, 16});
    stall_pct = 0;
    axi_write(20'h00C, 32'h1, 4'hF, ORDER_TOGETHER);
    axi_write(20'h8000 + 128 * 255, 32'hB0B0_00FF, 4'hF, ORDER_TOGETHER);
    axi_write(20'h8000 + 128 * 255 + 64, 32'hB1B1_00FF, 4'hF, ORDER_TOGETHER);
    axi_write(20'h00C, 32'h1, 4'hF, ORDER_TOGETHER);
    stall_pct = 30;
    idle(100);
    forced_row = 255;
    idle(40);
    forced_row = -1;
    wait_not_busy();
    idle(2000);
    axi_read(20'h8000 + 128 * 255, data);
    expect_eq("row 255 word 0 after the second commit", data, 32'hB0B0_00FF);
    axi_read(20'h8000 + 128 * 255 + 64, data);
    expect_eq("row 255 word 16 after the second commit", data, 32'hB1B1_00FF);
    axi_read(20'h8000 + 128 * 254, data);
    expect_eq("row 254 word 0 after the second commit", data, tbl_value(254, 0, 3));
  endtask

  // A release in every cycle, so one lands in the cycle of the flip. The
  // builder stand-in keeps reading the old bank until its frames drain.
  task automatic test_commit_release();
    $display("[%0d] commit during a release in every cycle", cycle);
    gen_en = 1;
    bld_en = 1;
    wait_not_busy();
    fill_table(4, '{16, 20, 31});
    rel_pct  = 100;
    done_pct = 20;
    rel_en   = 1;
    idle(30);
    axi_write(20'h00C, 32'h1);
    idle(20);
    rel_en = 0;
    wait_not_busy();
    foreach (inflight_q[i])
      if (inflight_q[i] != gen_bank)
        fail("COMMIT_BUSY cleared with frames of the old bank in flight");
    rel_pct  = 30;
    done_pct = 30;
  endtask

  // One release a few cycles after the commit is accepted, with no other
  // frame in flight. One of the offsets puts it in the cycle of the flip.
  task automatic test_flip_release();
    logic [1:0] resp;
    $display("[%0d] single release around the flip", cycle);
    gen_en = 1;
    bld_en = 1;
    for (int offset = 0; offset < 8; offset++) begin
      wait_not_busy();
      while (inflight_q.size() != 0) @(posedge clk);
      fill_table(5 + offset, '{16});
      done_hold = 1;
      fork
        axi_write_at(20'h00C, 32'h1, 4'hF, 0, 0, resp);
        begin
          idle(offset);
          rel_once = 1;
        end
      join
      idle(80);
      done_hold = 0;
    end
    wait_not_busy();
  endtask

  task automatic test_copy_slot();
    int unsigned start;
    $display("[%0d] copy slot under full consumer load", cycle);
    gen_en   = 1;
    bld_en   = 1;
    max_wait = 0;
    wait_not_busy();
    axi_write(20'h00C, 32'h1);
    start = cycle;
    wait_not_busy();
    if (cycle - start > COPY_BOUND) fail($sformatf("copy took %0d cycles", cycle - start));
    if (max_wait != 1) fail($sformatf("generator port longest wait %0d, expected 1", max_wait));
    $display("[%0d] copy took %0d cycles under full load", cycle, cycle - start);

    gen_en = 0;
    bld_en = 0;
    idle(4);
    axi_write(20'h00C, 32'h1);
    start = cycle;
    wait_not_busy();
    if (cycle - start > 300) fail($sformatf("idle copy took %0d cycles", cycle - start));
    gen_en = 1;
    bld_en = 1;
  endtask

  task automatic test_path_resets();
    logic [31:0] data;
    logic [1:0] resp;
    logic [1:0] rresp_seen;
    int tpl_before;
    int unsigned released_at;
    $display("[%0d] path resets", cycle);
    stall_pct = 0;

    // Transmit path held
    rel_en = 1;
    idle(20);
    axi_write(20'h008, 32'h1);
    if (tx_rst_n) fail("transmit path not held after CTRL.TX_RESET");
    if (!rx_rst_n) fail("receive path held by CTRL.TX_RESET");
    tpl_before = win_requests[WIN_TPL];
    axi_write(20'h014, 32'h0000_0101);
    axi_write(20'h20000, 32'h1);
    axi_read(20'h20010, data);
    axi_read(20'h40000, data);
    axi_read(20'h410, data);
    axi_read(20'h010, data);
    axi_write(20'h8000, 32'h1234);
    axi_write(20'h00C, 32'h1);
    wait_not_busy();
    if (win_requests[WIN_TPL] != tpl_before) fail("template request sent while the path was held");
    if (inflight_q.size() != 0) fail("frames in flight while the transmit path is held");

    // Release, with a template read accepted with the write and a stream
    // command in the cycle after the response
    fork
      axi_write_at(20'h008, 32'h0, 4'hF, 0, 0, resp);
      axi_read_at(20'h20010, 0, data, rresp_seen);
    join
    expect_eq("template read right after TX_RESET ends", 32'(rresp_seen), 32'(OKAY));
    axi_write_at(20'h014, 32'h0000_0102, 4'hF, 0, 0, resp);
    expect_eq("STREAM_CMD right after TX_RESET ends", 32'(resp), 32'(OKAY));
    rel_en = 0;

    // Receive path held
    axi_write(20'h008, 32'h2);
    if (rx_rst_n || !tx_rst_n) fail("CTRL.RX_RESET drives the wrong path reset");
    axi_read(20'h40000, data);
    axi_read(20'h40040, data);
    axi_write(20'h20020, 32'h55);
    axi_read(20'h20020, data);
    axi_write(20'h014, 32'h0000_0103);
    fork
      axi_write_at(20'h008, 32'h0, 4'hF, 0, 0, resp);
      axi_read_at(20'h40044, 0, data, rresp_seen);
    join
    expect_eq("result read right after RX_RESET ends", 32'(rresp_seen), 32'(OKAY));
    axi_read_at(20'h40004, 0, data, rresp_seen);

    // Both held, each released alone
    axi_write(20'h008, 32'h3);
    axi_write(20'h008, 32'h1);
    axi_read(20'h40008, data);
    axi_write(20'h008, 32'h0);
    released_at = cycle;
    axi_write(20'h014, 32'h0000_0104);
    stall_pct = 30;
  endtask

  // A STREAM_CMD write waits while the scheduler's queue is full. A read
  // accepted behind it waits too, because accesses are performed in the order
  // of acceptance. Both are answered once the queue has room again.
  task automatic stream_cmd_wait_case(input logic [31:0] command, input int hold);
    logic [1:0] wresp;
    logic [1:0] rresp_seen;
    logic [31:0] data;
    int unsigned raised_at;
    int unsigned answered_at;
    stream_cmd_ready = 1'b0;
    fork
      axi_write_at(20'h014, command, 4'hF, 0, 0, wresp);
      begin
        idle(3);
        axi_read_at(20'h028, 0, data, rresp_seen);
      end
      begin
        repeat (hold) begin
          @(posedge clk);
          if (bvalid) fail("STREAM_CMD answered while the scheduler's queue is full");
          if (rvalid) fail("read behind a waiting STREAM_CMD answered first");
          if (stream_cmd.valid) fail("stream command issued while the queue is full");
        end
        @(negedge clk);
        stream_cmd_ready = 1'b1;
        raised_at = cycle;
        while (!bvalid) @(posedge clk);
        answered_at = cycle;
        if (answered_at - raised_at > 8)
          fail($sformatf(
               "STREAM_CMD answered %0d cycles after the queue had room", answered_at - raised_at));
      end
    join
    expect_eq("STREAM_CMD response after the wait", 32'(wresp), 32'(OKAY));
    expect_eq("read behind the waiting STREAM_CMD", 32'(rresp_seen), 32'(OKAY));
    if (model.cmd_q.size() != 0) fail("stream command lost after the wait");
  endtask

  task automatic test_stream_cmd_wait();
    $display("[%0d] STREAM_CMD held by a full scheduler queue", cycle);
    stall_pct = 0;
    stream_cmd_ready_low_check = 1;
    stream_cmd_wait_case(32'h0000_0107, 30);
    stream_cmd_wait_case(32'h0001_0200, 1);
    stream_cmd_wait_case(32'h0000_0003, 12);

    // Ready falls and rises at random under back-to-back commands
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          logic [31:0] op;
          logic [31:0] stream;
          op = $urandom_range(1, 2);
          stream = $urandom_range(0, 255);
          axi_write(20'h014, (op << 8) | stream);
        end
      end
      begin
        for (int i = 0; i < 400; i++) begin
          @(negedge clk);
          stream_cmd_ready = ($urandom_range(0, 2) != 0);
        end
        stream_cmd_ready = 1'b1;
      end
    join
    stream_cmd_ready = 1'b1;
    stream_cmd_ready_low_check = 0;
    stall_pct = 30;
  endtask

  // RANDOM TRAFFIC
  function automatic logic [19:0] random_addr();
    int pick = $urandom_range(0, 99);
    if (pick < 25) return 20'(CSR_LIST[$urandom_range(0, CSR_LIST_N-1)]);
    if (pick < 28) return 20'(32'h1000 + 4 * $urandom_range(0, 2));
    if (pick < 30) return 20'(32'h1040 + 4 * $urandom_range(0, 15));
    if (pick < 55) return 20'(32'h8000 + 128 * $urandom_range(0, 255) + 4 * $urandom_range(0, 31));
    if (pick < 65) return 20'(32'h20000 + 4 * $urandom_range(0, 63));
    if (pick < 75) return 20'(32'h40000 + 4 * $urandom_range(0, 32767));
    if (pick < 82) return 20'(32'h400 + 4 * $urandom_range(0, 31));
    if (pick < 90) return 20'($urandom);
    return 20'(32'h20000 + $urandom_range(0, 3));
  endfunction

  function automatic logic [31:0] random_wdata(input logic [19:0] addr);
    case (addr)
      20'h008: return ($urandom_range(0, 9) == 0) ? 32'($urandom_range(0, 3)) : 32'h0;
      20'h00C: return ($urandom_range(0, 4) == 0) ? 32'h1 : ($urandom & 32'h3E);
      20'h014: return $urandom & 32'h0001_03FF;
      20'h06C: return $urandom & 32'h7;
      default: return $urandom;
    endcase
  endfunction

  task automatic random_writer(input int n);
    logic [19:0] addr;
    for (int i = 0; i < n && !abort; i++) begin
      addr = random_addr();
      axi_write(addr, random_wdata(addr), ($urandom_range(0, 19) == 0) ? 4'($urandom) : 4'hF);
      idle($urandom_range(0, 3));
    end
  endtask

  task automatic random_reader(input int n);
    logic [31:0] data;
    for (int i = 0; i < n && !abort; i++) begin
      axi_read(random_addr(), data);
      idle($urandom_range(0, 3));
    end
  endtask

  task automatic test_random(input int n);
    $display("[%0d] random traffic, %0d writes and %0d reads", cycle, n, n);
    gen_en = 1;
    bld_en = 1;
    rel_en = 1;
    fork
      random_writer(n);
      random_reader(n);
    join
    rel_en = 0;
    axi_write(20'h008, 32'h0);
  endtask

  // WHOLE-BLOCK RESET
  task automatic block_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic test_block_reset();
    logic [31:0] data;
    $display("[%0d] block reset in mid-traffic and access in the first cycle after", cycle);
    gen_en = 1;
    bld_en = 1;
    rel_en = 1;
    win_lat_max = 8;
    fork
      begin
        fork
          random_writer(1000);
          random_reader(1000);
        join
      end
      begin
        idle($urandom_range(200, 600));
        abort = 1;
        block_reset($urandom_range(6, 10));

        // First cycle after the reset: a stream command and a read together
        awvalid <= 1'b1;
        awaddr  <= 20'h014;
        wvalid  <= 1'b1;
        wdata   <= 32'h0000_0109;
        wstrb   <= 4'hF;
        arvalid <= 1'b1;
        araddr  <= 20'h028;
        bready  <= 1'b1;
        rready  <= 1'b1;
        rst_n   <= 1'b1;
        @(posedge clk);
        if (!awready || !wready || !arready)
          fail("AXI port not ready in the first cycle after reset");
        if (!tx_rst_n || !rx_rst_n) fail("path reset held in the first cycle after reset");
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        arvalid <= 1'b0;
        while (!(bvalid && bready)) @(posedge clk);
        while (!(rvalid && rready)) @(posedge clk);
        bready <= 1'b0;
        rready <= 1'b0;
      end
    join
    abort = 0;
    win_lat_max = 4;
    rel_en = 0;
    idle(4);
    test_reset_values();
  endtask

  // SCHEDULER TABLE PASS
  // The scheduler reports its first table pass for a fixed time after any
  // reset of the transmit path, the block reset included. The flag is not
  // gated with that reset.
  int unsigned fill_left;
  int unsigned fill_last_at;
  int unsigned commit_last_at;

  always @(posedge clk) begin
    if (!tx_rst_n) begin
      fill_left <= FILL_CYCLES;
    end else if (fill_left != 0) begin
      fill_left <= fill_left - 1;
    end
    if (sched_fill) fill_last_at <= cycle;
    if (commit) commit_last_at <= cycle;
  end

  assign sched_fill = (fill_left != 0);

  // A commit written just after a transmit reset waits for the first pass,
  // and one written just after the block reset does not.
  task automatic test_commit_fill();
    logic [31:0] data;
    $display("[%0d] commit during the first table pass", cycle);
    wait_not_busy();
    axi_write(20'h008, 32'h1);
    axi_write(20'h008, 32'h0);
    axi_read(20'h010, data);
    if (!sched_fill) fail("table pass over before STATUS was read");
    expect_eq("COMMIT_BUSY in the pass after a transmit reset", data & 32'h1, 32'h1);
    axi_write(20'h00C, 32'h1);
    wait_not_busy();
    if (commit_last_at <= fill_last_at) fail("commit acted in the pass after a transmit reset");

    block_reset(6);
    rst_n <= 1'b1;
    idle(2);
    axi_read(20'h010, data);
    expect_eq("COMMIT_BUSY in the pass after the block reset", data & 32'h1, 32'h0);
    axi_write(20'h00C, 32'h1);
    idle(2);
    if (!sched_fill) fail("table pass over before the commit after the block reset");
    if (commit_last_at + 4 < cycle) fail("commit held in the pass after the block reset");
    wait_not_busy();
  endtask

  // MAIN
  initial begin
    block_reset(4);
    rst_n <= 1'b1;
    idle(2);

    test_reset_values();
    test_access_types();
    test_slverr();
    test_inc_ns();
    test_slew_range();
    test_live_views();
    test_windows();
    test_ordering();
    test_commands();
    test_mix();
    test_commit_busy();
    test_high_row();
    test_commit_release();
    test_flip_release();
    test_copy_slot();
    test_path_resets();
    test_commit_fill();
    test_stream_cmd_wait();
    test_random(600);
    test_block_reset();
    test_random(200);

    gen_en = 0;
    bld_en = 0;
    wait_not_busy();
    idle(20);
    if (exp_b_q.size() != 0 || exp_r_q.size() != 0) fail("responses still outstanding at the end");
    $display("accesses %0d, error responses %0d, generator reads %0d, builder reads %0d", accesses,
             slverrs, gen_reads, bld_reads);
    $display("builder reads of the old bank before the drain %0d, unchecked %0d", bld_old_reads,
             bld_other_bank);
    if (bld_old_reads == 0) fail("no builder read of the old bank before a drain");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("RESULT: PASS");
    $finish;
  end

endmodule
