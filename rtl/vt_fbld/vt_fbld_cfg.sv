// Frame builder front end: stream table reads and per-frame preparation.
module vt_fbld_cfg
  import vt_pkg::*;
  import vt_fbld_pkg::*;
#(
    parameter int QUEUE_DEPTH = 8
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_desc_valid,
    input  tx_desc_t    i_desc,
    output logic        o_desc_ready,
    output tbl_req_t    o_tbl_req,
    input  tbl_rsp_t    i_tbl_rsp,
    output logic        o_cfg_done_valid,
    output logic        o_cfg_done_bank,
    output logic        o_frame_valid,
    output fbld_frame_t o_frame,
    output fbld_hdr_t   o_frame_hdr,
    input  logic        i_frame_ready
);

  localparam int DESC_DEPTH = 2;
  localparam int RESERVE_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [RESERVE_W-1:0] RESERVE_MAX = RESERVE_W'(QUEUE_DEPTH);
  localparam int LAST_READ = TBL_RD_LAT - 1;
  localparam logic [LEN_W:0] SIG_END_ROOM = (LEN_W + 1)'(SIG_BYTES + FCS_BYTES);

  // Back steps that align the PRBS to the beat holding the first payload
  // byte, one per bit of the template tail (8 to 256 bits).
  localparam prbs_mat_t BACK_1 = prbs_step_matrix(-8);
  localparam prbs_mat_t BACK_2 = prbs_step_matrix(-16);
  localparam prbs_mat_t BACK_4 = prbs_step_matrix(-32);
  localparam prbs_mat_t BACK_8 = prbs_step_matrix(-64);
  localparam prbs_mat_t BACK_16 = prbs_step_matrix(-128);
  localparam prbs_mat_t BACK_32 = prbs_step_matrix(-256);

  // DESCRIPTOR INPUT
  logic                        desc_fifo_ready;
  logic                        head_valid;
  tx_desc_t                    head_desc;
  logic                        taken;

  // TABLE READS IN FLIGHT
  logic        [RESERVE_W-1:0] reserved_r;
  logic        [RESERVE_W-1:0] reserved_nxt;
  logic                        read_valid_r    [TBL_RD_LAT];
  tx_desc_t                    read_desc_r     [TBL_RD_LAT];

  // RESPONSE AND PREPARATION STAGES
  logic                        rsp_valid_r;
  tx_desc_t                    rsp_desc_r;
  // The modifier and L3 fields go to the modifier state straight from the
  // table data, so this copy leaves them unused.
  /* verilator lint_off UNUSEDSIGNAL */
  bld_cfg_t                    rsp_cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  bld_cfg_t                    tbl_cfg;
  logic                        prep_valid_r;
  fbld_frame_t                 prep_frame_r;
  fbld_frame_t                 prep_frame_nxt;
  logic                        back_valid_r;
  fbld_frame_t                 back_frame_r;
  fbld_frame_t                 back_frame_nxt;
  logic                        last_valid_r;
  fbld_frame_t                 last_frame_r;
  fbld_frame_t                 last_frame_nxt;

  // MODIFIER STATE
  logic                        mod_valid;
  fbld_hdr_t                   mod_hdr;
  fbld_hdr_t                   back_hdr_r;
  fbld_hdr_t                   last_hdr_r;
  logic                        hdr_ready;
  logic                        hdr_valid;

  // FRAME QUEUE
  logic                        queue_ready;
  fbld_frame_t                 queue_frame;
  logic                        frame_pop;

  // The fill counts of both queues are not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  vt_fifo #(
      .WIDTH($bits(tx_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_desc_valid),
      .o_ready(desc_fifo_ready),
      .i_data (i_desc),
      .o_valid(head_valid),
      .i_ready(taken),
      .o_data (head_desc),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A descriptor taken in a reset cycle is dropped, and so is the scheduler's
  // copy, because both are reset at the same edge.
  assign o_desc_ready = desc_fifo_ready;

  // TABLE REQUEST
  // A read is only asked for while the frame queue has a slot reserved for
  // it, because the response cannot be held back. The table port is not
  // ready while CTRL holds the path in reset, and a read taken in the first
  // cycle of the block reset is forgotten by both sides.
  always_comb begin
    o_tbl_req.req  = head_valid && (reserved_r != RESERVE_MAX);
    o_tbl_req.row  = head_desc.stream;
    o_tbl_req.bank = head_desc.bank;
  end

  assign taken = o_tbl_req.req && i_tbl_rsp.ready[o_tbl_req.bank];
  assign frame_pop = o_frame_valid && i_frame_ready;

  always_comb begin
    reserved_nxt = reserved_r;
    if (taken && !frame_pop) begin
      reserved_nxt = reserved_r + 1'b1;
    end else if (frame_pop && !taken) begin
      reserved_nxt = reserved_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_nxt;
    end
  end

  // READ DELAY LINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < TBL_RD_LAT; stage++) begin
        read_valid_r[stage] <= 1'b0;
      end
    end else begin
      read_valid_r[0] <= taken;
      for (int stage = 1; stage < TBL_RD_LAT; stage++) begin
        read_valid_r[stage] <= read_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (taken) begin
      read_desc_r[0] <= head_desc;
    end
    for (int stage = 1; stage < TBL_RD_LAT; stage++) begin
      read_desc_r[stage] <= read_desc_r[stage-1];
    end
  end

  // RESPONSE
  assign tbl_cfg = bld_cfg_decode(i_tbl_rsp.rdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= read_valid_r[LAST_READ];
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r[LAST_READ]) begin
      rsp_desc_r <= read_desc_r[LAST_READ];
      rsp_cfg_r  <= tbl_cfg;
    end
  end

  // MODIFIERS
  // The state step runs beside the response and preparation stages, and its
  // result joins the frame at the back step stage.
  vt_fbld_mod u_mod (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (read_valid_r[LAST_READ]),
      .i_stream   (read_desc_r[LAST_READ].stream),
      .i_index    (read_desc_r[LAST_READ].index),
      .i_first    (read_desc_r[LAST_READ].first),
      .i_mods     (tbl_cfg.mods),
      .i_ip_en    (tbl_cfg.ip_en),
      .i_ip_v6    (tbl_cfg.ip_v6),
      .i_l4_en    (tbl_cfg.l4_en),
      .i_ip_offset(tbl_cfg.ip_offset),
      .o_valid    (mod_valid),
      .o_hdr      (mod_hdr)
  );

  assign o_cfg_done_valid = rsp_valid_r;
  assign o_cfg_done_bank  = rsp_desc_r.bank;

  // LENGTHS AND SIGNATURE POSITION
  always_comb begin
    logic [LEN_W-1:0] body_len;
    logic [LEN_W-1:0] last_byte;
    logic [LEN_W-1:0] tpl_len;
    logic [  LEN_W:0] from_end;

    body_len = rsp_desc_r.len - LEN_W'(FCS_BYTES);
    last_byte = body_len - 1'b1;
    tpl_len = (rsp_cfg_r.tpl_len < body_len) ? rsp_cfg_r.tpl_len : body_len;
    from_end = {1'b0, rsp_desc_r.len} - SIG_END_ROOM - {1'b0, rsp_cfg_r.sig_offset};

    prep_frame_nxt.info.desc = rsp_desc_r;
    prep_frame_nxt.info.fcs_err = rsp_cfg_r.fcs_err;
    prep_frame_nxt.info.sig_valid = rsp_cfg_r.sig_en;
    prep_frame_nxt.info.sig_crc_part = '0;
    prep_frame_nxt.info.l4 = '0;

    // A negative position becomes all ones, which never passes the fit rule.
    if (!rsp_cfg_r.sig_from_end) begin
      prep_frame_nxt.info.sig_pos = rsp_cfg_r.sig_offset;
    end else if (from_end[LEN_W]) begin
      prep_frame_nxt.info.sig_pos = '1;
    end else begin
      prep_frame_nxt.info.sig_pos = from_end[LEN_W-1:0];
    end
    prep_frame_nxt.tpl_base = rsp_cfg_r.tpl_base;
    prep_frame_nxt.last_beat = last_byte[LEN_W-1:BEAT_OFS_W];
    prep_frame_nxt.last_bytes = {1'b0, last_byte[BEAT_OFS_W-1:0]} + 1'b1;
    prep_frame_nxt.tpl_beats = tpl_len[LEN_W-1:BEAT_OFS_W];
    prep_frame_nxt.tpl_tail = tpl_len[BEAT_OFS_W-1:0];
    prep_frame_nxt.prbs = (rsp_cfg_r.payload == PAYLOAD_PRBS);
    prep_frame_nxt.prbs_state = (rsp_cfg_r.prbs_seed == '0) ? '1 : rsp_cfg_r.prbs_seed;
  end

  // PRBS BACK STEPS
  // The state is moved back by the template tail so that the payload stream
  // lines up with the first byte of beat tpl_beats. The bytes it emits before
  // the payload start fall under the template and are never sent.
  always_comb begin
    back_frame_nxt = prep_frame_r;
    if (prep_frame_r.tpl_tail[0]) begin
      back_frame_nxt.prbs_state = prbs_apply(BACK_1, back_frame_nxt.prbs_state);
    end
    if (prep_frame_r.tpl_tail[1]) begin
      back_frame_nxt.prbs_state = prbs_apply(BACK_2, back_frame_nxt.prbs_state);
    end
  end

  always_comb begin
    last_frame_nxt = back_frame_r;
    if (back_frame_r.tpl_tail[2]) begin
      last_frame_nxt.prbs_state = prbs_apply(BACK_4, last_frame_nxt.prbs_state);
    end
    if (back_frame_r.tpl_tail[3]) begin
      last_frame_nxt.prbs_state = prbs_apply(BACK_8, last_frame_nxt.prbs_state);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_valid_r <= 1'b0;
      back_valid_r <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      prep_valid_r <= rsp_valid_r;
      back_valid_r <= prep_valid_r;
      last_valid_r <= back_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prep_frame_r <= prep_frame_nxt;
    back_frame_r <= back_frame_nxt;
    last_frame_r <= last_frame_nxt;
    back_hdr_r   <= mod_hdr;
    last_hdr_r   <= back_hdr_r;
  end

  // FRAME QUEUE
  always_comb begin
    queue_frame = last_frame_r;
    if (last_frame_r.tpl_tail[4]) begin
      queue_frame.prbs_state = prbs_apply(BACK_16, queue_frame.prbs_state);
    end
    if (last_frame_r.tpl_tail[5]) begin
      queue_frame.prbs_state = prbs_apply(BACK_32, queue_frame.prbs_state);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  vt_fifo #(
      .WIDTH($bits(fbld_frame_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_frame_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(last_valid_r),
      .o_ready(queue_ready),
      .i_data (queue_frame),
      .o_valid(o_frame_valid),
      .i_ready(i_frame_ready),
      .o_data (o_frame),
      .o_count()
  );

  // The header work waits in a queue of its own beside the frame queue, so
  // that each stays a flop array of at most 4,096 bits.
  vt_fifo #(
      .WIDTH($bits(fbld_hdr_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_hdr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(last_valid_r),
      .o_ready(hdr_ready),
      .i_data (last_hdr_r),
      .o_valid(hdr_valid),
      .i_ready(i_frame_ready),
      .o_data (o_frame_hdr),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_desc_valid && !o_desc_ready |=> i_desc_valid && $stable(
      i_desc
  ))
  else $error("vt_fbld_cfg: descriptor changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid && o_desc_ready |->
      (i_desc.len >= LEN_W'(FRAME_MIN)) && (i_desc.len <= LEN_W'(FRAME_MAX)))
  else $error("vt_fbld_cfg: descriptor length out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tbl_req.req && !taken |=> o_tbl_req.req && $stable(
      o_tbl_req
  ))
  else $error("vt_fbld_cfg: table request dropped before it was taken");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tbl_rsp.rvalid == read_valid_r[LAST_READ])
  else $error("vt_fbld_cfg: table data out of step with its request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tbl_rsp.rvalid |-> i_tbl_rsp.bank == read_desc_r[LAST_READ].bank)
  else $error("vt_fbld_cfg: table data from the wrong bank");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mod_valid == prep_valid_r)
  else $error("vt_fbld_cfg: modifier state out of step with its frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hdr_valid == o_frame_valid) && (hdr_ready == queue_ready))
  else $error("vt_fbld_cfg: header queue out of step with the frame queue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_valid_r |-> queue_ready)
  else $error("vt_fbld_cfg: frame queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= RESERVE_MAX)
  else $error("vt_fbld_cfg: reservation count past the queue depth");
`endif

endmodule
