// Stream table with its two parts, the bank flip and the commit busy state.
module vt_regs_stream
  import vt_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_tx_rst_n,
    input  logic                    i_tx_reset,        // CTRL.TX_RESET
    input  logic                    i_cache_fill,      // rows not all read since the reset
    // COMMIT
    input  logic                    i_commit,
    output logic                    o_commit,
    output logic                    o_commit_busy,
    output logic                    o_active_bank,
    // FRAMES IN FLIGHT
    input  logic                    i_release_valid,
    input  logic                    i_release_bank,
    input  logic                    i_bld_done_valid,
    input  logic                    i_bld_done_bank,
    // CONSUMERS
    input  tbl_req_t                i_gen_tbl_req,
    output tbl_rsp_t                o_gen_tbl_rsp,
    input  tbl_req_t                i_bld_tbl_req,
    output tbl_rsp_t                o_bld_tbl_rsp,
    // HOST
    input  logic                    i_host_en,
    input  logic                    i_host_we,
    input  logic     [TX_SID_W-1:0] i_host_row,
    input  logic     [         5:0] i_host_word,       // extension flag, word
    input  logic     [        31:0] i_host_wdata,
    output logic     [        31:0] o_host_rdata
);

  localparam int INFLIGHT_W = 10;
  localparam int BANKS = 2;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_DRAIN,
    COMMIT_COPY
  } commit_state_e;

  commit_state_e                  commit_state_r;
  commit_state_e                  commit_state_nxt;
  logic                           active_bank_r;
  logic                           active_bank_nxt;
  logic                           commit_pulse_r;
  logic                           cache_fill_r;
  logic                           tx_reset_seen_r;
  logic          [INFLIGHT_W-1:0] inflight_r       [BANKS];
  logic          [INFLIGHT_W-1:0] inflight_nxt     [BANKS];
  logic                           old_bank;
  logic                           drained;
  logic                           copy_start;
  logic                           gen_copy_busy;
  logic                           bld_copy_busy;
  logic                           host_part;
  logic                           host_part_r;
  tbl_req_t                       gen_req;
  tbl_rsp_t                       gen_rsp;
  logic          [          31:0] gen_host_rdata;
  logic          [          31:0] bld_host_rdata;

  // In-flight frames per bank
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      inflight_nxt[bank] = inflight_r[bank] +
          INFLIGHT_W'(i_release_valid && (i_release_bank == 1'(bank))) -
          INFLIGHT_W'(i_bld_done_valid && (i_bld_done_bank == 1'(bank)));
      if (!i_tx_rst_n) begin
        inflight_nxt[bank] = '0;
      end
    end
  end

  // COMMIT
  // The flip waits for the previous copy. The copy starts in the cycle the
  // last frame of the old bank leaves the builder, so the builder never reads
  // a half-copied row.
  assign old_bank = !active_bank_r;
  assign drained = (inflight_nxt[old_bank] == '0);
  assign copy_start = (commit_state_r == COMMIT_DRAIN) && drained;

  always_comb begin
    commit_state_nxt = commit_state_r;
    active_bank_nxt  = active_bank_r;

    case (commit_state_r)
      COMMIT_IDLE: begin
        if (i_commit) begin
          active_bank_nxt  = !active_bank_r;
          commit_state_nxt = COMMIT_DRAIN;
        end
      end
      COMMIT_DRAIN: begin
        if (drained) begin
          commit_state_nxt = COMMIT_COPY;
        end
      end
      COMMIT_COPY: begin
        if (!gen_copy_busy && !bld_copy_busy) begin
          commit_state_nxt = COMMIT_IDLE;
        end
      end
      default: begin
        commit_state_nxt = COMMIT_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_state_r  <= COMMIT_IDLE;
      active_bank_r   <= 1'b0;
      commit_pulse_r  <= 1'b0;
      cache_fill_r    <= 1'b0;
      tx_reset_seen_r <= 1'b0;
      inflight_r[0]   <= '0;
      inflight_r[1]   <= '0;
    end else begin
      commit_state_r  <= commit_state_nxt;
      active_bank_r   <= active_bank_nxt;
      commit_pulse_r  <= (active_bank_nxt != active_bank_r);
      cache_fill_r    <= i_cache_fill && i_tx_rst_n && tx_reset_seen_r;
      tx_reset_seen_r <= tx_reset_seen_r || !i_tx_rst_n;
      inflight_r[0]   <= inflight_nxt[0];
      inflight_r[1]   <= inflight_nxt[1];
    end
  end

  // A start queued after a transmit reset waits until the scheduler has read
  // its row, and a commit behind it would change the bank that the start must
  // see. The commit therefore also waits for the scheduler's first pass after
  // a transmit reset. The pass begins a cycle before this register shows it,
  // which is safe because a start written in that cycle cannot have a commit
  // behind it yet. The pass after the block reset is not waited for, since
  // the active bank holds no defined row until the first commit. The
  // scheduler's flag is qualified with the path reset, because the scheduler
  // does not clear it in the first cycle of its reset.
  assign o_commit = commit_pulse_r;
  assign o_commit_busy = (commit_state_r != COMMIT_IDLE) || cache_fill_r;
  assign o_active_bank = active_bank_r;

  // TABLE PARTS
  // Words 0 to 15 of the main and the extension table belong to the generator
  // part, 16 to 31 to the builder part. Extension words take the upper lanes.
  // The generator reads the active bank whatever bank it names.
  always_comb begin
    gen_req = i_gen_tbl_req;
    gen_req.bank = active_bank_r;
    o_gen_tbl_rsp = gen_rsp;
    o_gen_tbl_rsp.ready = {BANKS{gen_rsp.ready[active_bank_r]}};
  end

  assign host_part = i_host_word[4];

  always_ff @(posedge i_clk) begin
    if (i_host_en) begin
      host_part_r <= host_part;
    end
  end

  vt_regs_tbl u_gen_tbl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tx_reset  (i_tx_reset),
      .i_active    (active_bank_r),
      .i_req       (gen_req),
      .o_rsp       (gen_rsp),
      .i_host_en   (i_host_en && !host_part),
      .i_host_we   (i_host_we),
      .i_host_row  (i_host_row),
      .i_host_lane ({i_host_word[5], i_host_word[3:0]}),
      .i_host_wdata(i_host_wdata),
      .o_host_rdata(gen_host_rdata),
      .i_copy_start(copy_start),
      .o_copy_busy (gen_copy_busy)
  );

  vt_regs_tbl u_bld_tbl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tx_reset  (i_tx_reset),
      .i_active    (active_bank_r),
      .i_req       (i_bld_tbl_req),
      .o_rsp       (o_bld_tbl_rsp),
      .i_host_en   (i_host_en && host_part),
      .i_host_we   (i_host_we),
      .i_host_row  (i_host_row),
      .i_host_lane ({i_host_word[5], i_host_word[3:0]}),
      .i_host_wdata(i_host_wdata),
      .o_host_rdata(bld_host_rdata),
      .i_copy_start(copy_start),
      .o_copy_busy (bld_copy_busy)
  );

  assign o_host_rdata = host_part_r ? bld_host_rdata : gen_host_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_host_en |-> !o_commit_busy)
  else $error("vt_regs_stream: host table access while a commit is busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit && o_commit_busy))
  else $error("vt_regs_stream: commit while the previous one is busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_release_valid && i_release_bank != active_bank_r && commit_state_r == COMMIT_COPY))
  else $error("vt_regs_stream: frame of the old bank released during the copy");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_inflight_check
    assert property (@(posedge i_clk) disable iff (!i_tx_rst_n)
        !(i_bld_done_valid && i_bld_done_bank == 1'(bank) && inflight_r[bank] == '0 &&
          !(i_release_valid && i_release_bank == 1'(bank))))
    else $error("vt_regs_stream: builder done without a released frame");
    assert property (@(posedge i_clk) disable iff (!i_tx_rst_n) !(&inflight_r[bank]))
    else $error("vt_regs_stream: in-flight frame count full");
  end
`endif

endmodule
