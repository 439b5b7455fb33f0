// Capture registers and the host window onto them and the ring.
module vt_cap_regs
  import vt_pkg::*;
  import vt_cap_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,       // whole block, configuration
    input  logic             i_path_rst_n,  // receive path, window state
    input  win_req_t         i_win_req,
    output win_rsp_t         o_win_rsp,
    // commands and the configuration taken at ARM
    output logic             o_arm,
    output logic             o_stop,
    output logic             o_trigger,
    output cap_cfg_t         o_cfg,
    input  cap_stat_t        i_stat,
    // ring reads
    output logic             o_rd_valid,
    output logic      [15:2] o_rd_addr,
    input  logic             i_rd_grant,
    input  logic             i_rd_valid,
    input  logic      [31:0] i_rd_data
);

  localparam logic [3:0] RING_PAGE = 4'h8;
  localparam logic [LEN_W-1:0] SLICE_DEFAULT = '1;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_CMD,
    REG_STATUS,
    REG_SLICE,
    REG_PRE,
    REG_POST,
    REG_TRIG_MASK,
    REG_MATCH_OFFSET,
    REG_MATCH_DATA,
    REG_MATCH_MASK,
    REG_TRIG_POS,
    REG_FIRST_POS,
    REG_WRITE_POS,
    REG_RECORDS,
    REG_TRIG_INDEX,
    REG_SKIP_WORD,
    REG_SKIP_BUSY
  } reg_e;

  // CONFIGURATION
  logic [      LEN_W-1:0]      slice_r;
  logic [      PRE_W-1:0]      pre_r;
  logic [     POST_W-1:0]      post_r;
  logic [    CLASS_N-1:0]      trig_mask_r;
  logic [      LEN_W-1:0]      match_offset_r;
  logic [MATCH_BYTES-1:0][7:0] match_data_r;
  logic [MATCH_BYTES-1:0][7:0] match_mask_r;

  // DECODE
  reg_e                        reg_sel;
  logic                        ring_sel;
  logic                        reg_ro;
  logic                        access_err;
  logic [            1:0]      pattern_word;
  logic [           31:0]      reg_rdata;

  assign ring_sel = (i_win_req.addr[19:16] == RING_PAGE);
  assign pattern_word = i_win_req.addr[3:2];

  always_comb begin
    reg_sel = REG_NONE;
    if (i_win_req.addr[19:8] == 12'h002) begin
      case (i_win_req.addr[7:2])
        6'h00: reg_sel = REG_CMD;
        6'h01: reg_sel = REG_STATUS;
        6'h02: reg_sel = REG_SLICE;
        6'h03: reg_sel = REG_PRE;
        6'h04: reg_sel = REG_POST;
        6'h05: reg_sel = REG_TRIG_MASK;
        6'h06: reg_sel = REG_MATCH_OFFSET;
        6'h08, 6'h09, 6'h0A, 6'h0B: reg_sel = REG_MATCH_DATA;
        6'h0C, 6'h0D, 6'h0E, 6'h0F: reg_sel = REG_MATCH_MASK;
        6'h10: reg_sel = REG_TRIG_POS;
        6'h11: reg_sel = REG_FIRST_POS;
        6'h12: reg_sel = REG_WRITE_POS;
        6'h13: reg_sel = REG_RECORDS;
        6'h14: reg_sel = REG_TRIG_INDEX;
        6'h15: reg_sel = REG_SKIP_WORD;
        6'h16: reg_sel = REG_SKIP_BUSY;
        default: reg_sel = REG_NONE;
      endcase
    end

    case (reg_sel)
      REG_STATUS, REG_TRIG_POS, REG_FIRST_POS, REG_WRITE_POS, REG_RECORDS, REG_TRIG_INDEX,
          REG_SKIP_WORD, REG_SKIP_BUSY:
      reg_ro = 1'b1;
      default: reg_ro = 1'b0;
    endcase

    access_err = ring_sel ? i_win_req.we : ((reg_sel == REG_NONE) || (i_win_req.we && reg_ro));
  end

  always_comb begin
    reg_rdata = '0;
    case (reg_sel)
      REG_STATUS: reg_rdata = 32'(i_stat.flags);
      REG_SLICE: reg_rdata = 32'(slice_r);
      REG_PRE: reg_rdata = 32'(pre_r);
      REG_POST: reg_rdata = 32'(post_r);
      REG_TRIG_MASK: reg_rdata = 32'(trig_mask_r);
      REG_MATCH_OFFSET: reg_rdata = 32'(match_offset_r);
      REG_MATCH_DATA: reg_rdata = match_data_r[4*pattern_word+:4];
      REG_MATCH_MASK: reg_rdata = match_mask_r[4*pattern_word+:4];
      REG_TRIG_POS: reg_rdata = {16'd0, i_stat.trig_pos, 3'd0};
      REG_FIRST_POS: reg_rdata = {16'd0, i_stat.first_pos, 3'd0};
      REG_WRITE_POS: reg_rdata = {16'd0, i_stat.write_pos, 3'd0};
      REG_RECORDS: reg_rdata = i_stat.records;
      REG_TRIG_INDEX: reg_rdata = i_stat.trig_index;
      // kept for software, always 0
      REG_SKIP_WORD: reg_rdata = '0;
      REG_SKIP_BUSY: reg_rdata = i_stat.skip_busy;
      default: reg_rdata = '0;
    endcase
  end

  // WINDOW
  // A register access is answered in the cycle after the request. A ring read
  // is registered, waits for its bank, and is answered after the read data.
  logic        start;
  logic        reg_start;
  logic        ring_start;
  logic        ring_wait_r;
  logic        ring_read_r;
  logic [15:2] ring_addr_r;
  logic        ack_r;
  logic        err_r;
  logic [31:0] rdata_r;
  logic        write_go;

  assign start      = i_win_req.valid && !ack_r && !ring_wait_r && !ring_read_r;
  assign ring_start = start && ring_sel && !access_err;
  assign reg_start  = start && !ring_start;
  assign write_go   = reg_start && !access_err && i_win_req.we;

  always_ff @(posedge i_clk) begin
    if (!i_path_rst_n) begin
      ack_r       <= 1'b0;
      err_r       <= 1'b0;
      rdata_r     <= '0;
      ring_wait_r <= 1'b0;
      ring_read_r <= 1'b0;
    end else begin
      ack_r <= reg_start || (ring_read_r && i_rd_valid);
      if (reg_start) begin
        err_r   <= access_err;
        rdata_r <= (access_err || i_win_req.we) ? '0 : reg_rdata;
      end else if (ring_read_r && i_rd_valid) begin
        err_r   <= 1'b0;
        rdata_r <= i_rd_data;
      end
      if (ring_start) begin
        ring_wait_r <= 1'b1;
      end else if (ring_wait_r && i_rd_grant) begin
        ring_wait_r <= 1'b0;
        ring_read_r <= 1'b1;
      end else if (ring_read_r && i_rd_valid) begin
        ring_read_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ring_start) begin
      ring_addr_r <= i_win_req.addr[15:2];
    end
  end

  assign o_rd_valid = ring_wait_r;
  assign o_rd_addr = ring_addr_r;

  assign o_win_rsp.ack = ack_r;
  assign o_win_rsp.err = err_r;
  assign o_win_rsp.rdata = rdata_r;

  // COMMANDS
  // Commands act in the cycle of the acknowledge, one cycle after the write.
  logic arm;
  logic arm_r;
  logic stop_r;
  logic trigger_r;

  assign arm = write_go && (reg_sel == REG_CMD) && i_win_req.wdata[0];

  always_ff @(posedge i_clk) begin
    if (!i_path_rst_n) begin
      arm_r     <= 1'b0;
      stop_r    <= 1'b0;
      trigger_r <= 1'b0;
    end else begin
      arm_r     <= arm;
      stop_r    <= write_go && (reg_sel == REG_CMD) && i_win_req.wdata[1] && !arm;
      trigger_r <= write_go && (reg_sel == REG_CMD) && i_win_req.wdata[2] && !arm;
    end
  end

  assign o_arm     = arm_r;
  assign o_stop    = stop_r;
  assign o_trigger = trigger_r;

  // CONFIGURATION WRITES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_r        <= SLICE_DEFAULT;
      pre_r          <= '0;
      post_r         <= '0;
      trig_mask_r    <= '0;
      match_offset_r <= '0;
      match_data_r   <= '0;
      match_mask_r   <= '0;
    end else if (write_go) begin
      case (reg_sel)
        REG_SLICE: slice_r <= i_win_req.wdata[LEN_W-1:0];
        REG_PRE: pre_r <= i_win_req.wdata[PRE_W-1:0];
        REG_POST: post_r <= i_win_req.wdata[POST_W-1:0];
        REG_TRIG_MASK: trig_mask_r <= i_win_req.wdata[CLASS_N-1:0];
        REG_MATCH_OFFSET: match_offset_r <= i_win_req.wdata[LEN_W-1:0];
        REG_MATCH_DATA: match_data_r[4*pattern_word+:4] <= i_win_req.wdata;
        REG_MATCH_MASK: match_mask_r[4*pattern_word+:4] <= i_win_req.wdata;
        default: begin
        end
      endcase
    end
  end

  // CONFIGURATION TAKEN AT ARM
  // The pattern is placed on the three frame columns that it can touch, and
  // the shortest frame holding every masked byte is found, while idle.
  cap_cfg_t cfg_next;
  cap_cfg_t cfg_r;
  logic [2:0] shift;

  always_comb begin
    cfg_next            = '0;
    cfg_next.slice      = slice_r;
    cfg_next.pre        = pre_r;
    cfg_next.post       = post_r;
    cfg_next.trig_mask  = trig_mask_r;
    cfg_next.match_col  = match_offset_r[LEN_W-1:3];
    cfg_next.match_need = '0;
    shift               = match_offset_r[2:0];
    for (int index = 0; index < MATCH_BYTES; index++) begin
      cfg_next.slot_data[int'(shift)+index] = match_data_r[index];
      cfg_next.slot_mask[int'(shift)+index] = match_mask_r[index];
      if (match_mask_r[index] != 8'h00) begin
        cfg_next.match_need = NEED_W'(match_offset_r) + NEED_W'(index + 1);
      end
    end
  end

  // Taken a cycle after the ARM write, off the window decode, and in the same
  // cycle as the run starts. No configuration write can come in between.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (arm_r) begin
      cfg_r <= cfg_next;
    end
  end

  assign o_cfg = cfg_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_path_rst_n) ack_r |=> !ack_r)
  else $error("vt_cap_regs: acknowledge longer than one cycle");
  assert property (@(posedge i_clk) disable iff (!i_path_rst_n) (ring_wait_r || ring_read_r) |-> i_win_req.valid)
  else $error("vt_cap_regs: request dropped before its acknowledge");
  assert property (@(posedge i_clk) disable iff (!i_path_rst_n) ring_start |-> ##[2:5] ack_r)
  else $error("vt_cap_regs: ring read not answered in time");
`endif

endmodule
