// Transmit MII encoder: FIFO, launch gate, DIC, launch-time patch and FCS.
module vt_tx_enc
  import vt_pkg::*;
  import vt_crc32_pkg::*;
  import vt_tx_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_beat_valid,
    input beat_t i_beat,
    input frame_info_t i_info,
    output logic o_beat_ready,
    // One launch descriptor per frame, in frame order, after the frame's last
    // beat was taken. The encoder holds room for it from the frame's first
    // beat on, so it has no ready.
    input logic i_desc_valid,
    input launch_desc_t i_desc,
    input stime_t i_stime,
    input ts_t i_col_ts[COL_N],
    input gate_time_t i_gate_time,
    input logic [GATE_NUM_W-1:0] i_gate_free,  // gated frames numbered below it are freed
    input logic [7:0] i_ipg,
    output logic [MII_DW-1:0] o_mii_data,
    output logic [MII_CW-1:0] o_mii_ctrl,
    output tx_evt_t o_evt,
    // A frame with tod_gate was launched: one cycle, LAUNCH_LEAD - 1 cycles
    // before the word with its start is at the port.
    output logic o_gate_launch,
    // A frame left without its transport correction starts at the port: one
    // cycle, with its o_evt.
    output logic o_csum_skip
);

  // The patch stage, the FCS engines, the merge and the output register must
  // fit in PLACE_LEAD cycles. Spare cycles are padded ahead of the engines.
  localparam int STAMP_PAD = PLACE_LEAD - CRC_LAT - 2;
  localparam logic signed [LANE_OFF_W-1:0] TS_END = LANE_OFF_W'(SIG_STAMP_BYTES);
  localparam logic signed [LANE_OFF_W-1:0] CRC_START = LANE_OFF_W'(SIG_CRC_SPAN);
  localparam logic signed [LANE_OFF_W-1:0] SIG_END = LANE_OFF_W'(SIG_BYTES);

  if (STAMP_PAD < 0) begin : g_lead_short
    $error("vt_tx_enc: PLACE_LEAD too small for the FCS latency");
  end

  // FIFO
  logic         [       4:0] half_count;
  logic         [HALF_W-1:0] half_first;
  logic         [HALF_W-1:0] half_second;
  logic         [       1:0] half_pop;
  logic                      info_valid;
  enc_info_t                 info;
  logic         [  NS_W-1:0] info_ns_prev;
  logic                      info_pop;
  logic                      frame_ready;
  frame_desc_t               head_desc;
  placed_word_t              place_word;
  start_t                    start;

  vt_tx_enc_fifo u_fifo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (i_beat_valid),
      .i_beat        (i_beat),
      .i_info        (i_info),
      .o_beat_ready  (o_beat_ready),
      .o_half_count  (half_count),
      .o_half_first  (half_first),
      .o_half_second (half_second),
      .i_half_pop    (half_pop),
      .o_info_valid  (info_valid),
      .o_info        (info),
      .o_info_ns_prev(info_ns_prev),
      .i_info_pop    (info_pop),
      .o_frame_ready (frame_ready),
      .i_desc_valid  (i_desc_valid),
      .i_desc        (i_desc),
      .o_desc        (head_desc)
  );

  // LAUNCH AND PLACEMENT
  vt_tx_enc_launch u_launch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stime       (i_stime),
      .i_ipg         (i_ipg),
      .i_half_count  (half_count),
      .i_half_first  (half_first),
      .i_half_second (half_second),
      .o_half_pop    (half_pop),
      .i_info_valid  (info_valid),
      .i_info        (info),
      .i_info_ns_prev(info_ns_prev),
      .i_desc        (head_desc),
      .i_gate_time   (i_gate_time),
      .i_gate_free   (i_gate_free),
      .o_info_pop    (info_pop),
      .i_frame_ready (frame_ready),
      .o_word        (place_word),
      .o_start       (start),
      .o_gate_launch (o_gate_launch)
  );

  // LAUNCH-TIME SUMS
  // The placement stage samples i_col_ts, exactly TX_STAMP_LEAD cycles before
  // the port. Stamp and signature CRC are ready for the start word, the
  // checksum for the word after it.
  logic [63:0] stamp  [SLOT_N];
  logic [31:0] sig_crc[SLOT_N];
  logic [15:0] csum   [SLOT_N];

  vt_tx_enc_sum u_sum (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (start),
      .i_col_ts (i_col_ts),
      .o_stamp  (stamp),
      .o_sig_crc(sig_crc),
      .o_csum   (csum)
  );

  // LAUNCH-TIME PATCH
  // The signature's stamp and CRC go first, and the checksum field takes only
  // bytes that the signature does not cover.
  placed_word_t patch_nxt;
  placed_word_t patch_r;

  always_comb begin
    logic signed [LANE_OFF_W-1:0] index;
    logic signed [LANE_OFF_W-1:0] field;
    logic                         in_sig;

    patch_nxt = place_word;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      for (int slot = 0; slot < SLOT_N; slot++) begin
        index  = LANE_OFF_W'(lane) - place_word.slot[slot].sig_off;
        field  = LANE_OFF_W'(lane) - place_word.slot[slot].csum_off;
        in_sig = place_word.slot[slot].sig_here && (index >= 0) && (index < SIG_END);
        if (in_sig && (index < TS_END)) begin
          patch_nxt.data[8*lane+:8] = stamp[slot][8*index[2:0]+:8];
        end else if (in_sig && (index >= CRC_START)) begin
          patch_nxt.data[8*lane+:8] = sig_crc[slot][8*index[1:0]+:8];
        end else if (!in_sig && place_word.slot[slot].csum_here && (field == 0)) begin
          patch_nxt.data[8*lane+:8] = csum[slot][15:8];
        end else if (!in_sig && place_word.slot[slot].csum_here && (field == 1)) begin
          patch_nxt.data[8*lane+:8] = csum[slot][7:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      patch_r <= idle_word();
    end else begin
      patch_r <= patch_nxt;
    end
  end

  // PAD
  placed_word_t crc_in;

  if (STAMP_PAD > 0) begin : g_pad
    placed_word_t pad_r[STAMP_PAD];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int stage = 0; stage < STAMP_PAD; stage++) begin
          pad_r[stage] <= idle_word();
        end
      end else begin
        pad_r[0] <= patch_r;
        for (int stage = 1; stage < STAMP_PAD; stage++) begin
          pad_r[stage] <= pad_r[stage-1];
        end
      end
    end

    assign crc_in = pad_r[STAMP_PAD-1];
  end else begin : g_no_pad
    assign crc_in = patch_r;
  end

  // FCS ENGINES
  logic        crc_valid [SLOT_N];
  logic [31:0] crc_value [SLOT_N];
  logic [31:0] crc_hold_r[SLOT_N];

  for (genvar slot = 0; slot < SLOT_N; slot++) begin : g_crc
    logic residue_ok;

    vt_crc32_256 u_crc (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (crc_in.slot[slot].crc_valid),
        .i_sof       (crc_in.slot[slot].sof),
        .i_eof       (crc_in.slot[slot].eof),
        .i_first     (crc_in.slot[slot].first),
        .i_last      (crc_in.slot[slot].last),
        .i_data      (crc_in.data),
        .o_valid     (crc_valid[slot]),
        .o_crc       (crc_value[slot]),
        .o_residue_ok(residue_ok)
    );

    // The receive-side residue check has no use here.
    // verilator lint_off UNUSEDSIGNAL
    logic unused_residue;
    assign unused_residue = residue_ok;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge i_clk) begin
      if (crc_valid[slot]) begin
        crc_hold_r[slot] <= crc_value[slot];
      end
    end
  end

  // DATA DELAY
  placed_word_t delay_r[CRC_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < CRC_LAT; stage++) begin
        delay_r[stage] <= idle_word();
      end
    end else begin
      delay_r[0] <= crc_in;
      for (int stage = 1; stage < CRC_LAT; stage++) begin
        delay_r[stage] <= delay_r[stage-1];
      end
    end
  end

  // FCS MERGE
  // The slot notes end at the FCS engines.
  // verilator lint_off UNUSEDSIGNAL
  placed_word_t              merge_word;
  // verilator lint_on UNUSEDSIGNAL
  logic         [      31:0] fcs;
  logic         [MII_DW-1:0] merge_data;

  assign merge_word = delay_r[CRC_LAT-1];

  always_comb begin
    logic signed [LANE_OFF_W-1:0] index;
    logic signed [LANE_OFF_W-1:0] base;

    fcs = crc_valid[merge_word.fcs_slot] ? crc_value[merge_word.fcs_slot] :
        crc_hold_r[merge_word.fcs_slot];
    if (merge_word.fcs_err) begin
      fcs = ~fcs;
    end

    base = LANE_OFF_W'(merge_word.fcs_rem) - LANE_OFF_W'(FCS_BYTES + 1);
    merge_data = merge_word.data;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      index = LANE_OFF_W'(lane) - base;
      if (merge_word.fcs_valid && (index >= 0) && (index < LANE_OFF_W'(FCS_BYTES))) begin
        merge_data[8*lane+:8] = fcs[8*index[1:0]+:8];
      end
    end
  end

  // OUTPUT
  logic    [MII_DW-1:0] out_data_r;
  logic    [MII_CW-1:0] out_ctrl_r;
  tx_evt_t              out_evt_r;
  logic                 out_skip_r;
  logic                 open_r;  // a frame is open at the port
  logic                 open_nxt;
  logic                 has_start;
  logic                 has_term;

  always_comb begin
    has_start = 1'b0;
    has_term  = 1'b0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if (merge_word.ctrl[lane] && (merge_word.data[8*lane+:8] == CC_START)) begin
        has_start = 1'b1;
      end
      if (merge_word.ctrl[lane] && (merge_word.data[8*lane+:8] == CC_TERM)) begin
        has_term = 1'b1;
      end
    end
    open_nxt = has_start || (open_r && !has_term);
  end

  // A reset that cuts a frame sends one word of error characters, so the link
  // partner sees the frame end in error rather than a silent truncation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < WORD_BYTES; lane++) begin
        out_data_r[8*lane+:8] <= open_r ? CC_ERROR : CC_IDLE;
      end
      out_ctrl_r <= '1;
      out_evt_r  <= '0;
      out_skip_r <= 1'b0;
      open_r     <= 1'b0;
    end else begin
      out_data_r <= merge_data;
      out_ctrl_r <= merge_word.ctrl;
      out_evt_r  <= merge_word.evt;
      out_skip_r <= merge_word.csum_skip;
      open_r     <= open_nxt;
    end
  end

  assign o_mii_data  = out_data_r;
  assign o_mii_ctrl  = out_ctrl_r;
  assign o_evt       = out_evt_r;
  assign o_csum_skip = out_skip_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic port_open_r;
  logic port_start;
  logic port_term;
  logic port_start_off_lane;

  always_comb begin
    port_start          = 1'b0;
    port_term           = 1'b0;
    port_start_off_lane = 1'b0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if (o_mii_ctrl[lane] && (o_mii_data[8*lane+:8] == CC_START)) begin
        port_start = 1'b1;
        if ((lane % COL_BYTES) != 0) begin
          port_start_off_lane = 1'b1;
        end
      end
      if (o_mii_ctrl[lane] && (o_mii_data[8*lane+:8] == CC_TERM)) begin
        port_term = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_open_r <= 1'b0;
    end else if (port_start) begin
      port_open_r <= 1'b1;
    end else if (port_term) begin
      port_open_r <= 1'b0;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !port_start_off_lane)
  else $error("vt_tx_enc: start outside lane 0 of a column");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_start |->
      (!port_open_r || port_term))
  else $error("vt_tx_enc: start while a frame is open");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_term && !port_start |-> port_open_r)
  else $error("vt_tx_enc: terminate outside a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.valid |-> port_start)
  else $error("vt_tx_enc: event without a start");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csum_skip |-> o_evt.valid)
  else $error("vt_tx_enc: checksum skip without its frame's start");
  // A slot's checksum is written in the cycle after its start word was
  // patched, before any word that carries the field.
  logic [SLOT_N-1:0] csum_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csum_ready_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOT_N; slot++) begin
        if (start.valid && (start.slot == 1'(slot))) begin
          csum_ready_r[slot] <= 1'b0;
        end else if (u_sum.sum_valid_r && (u_sum.sum_slot_r == 1'(slot))) begin
          csum_ready_r[slot] <= 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < SLOT_N; slot++) begin : g_csum_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) place_word.slot[slot].csum_here |->
        csum_ready_r[slot])
    else $error("vt_tx_enc: checksum field reached the patch before its sum");
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_word.fcs_valid &&
      (merge_word.fcs_rem > 6'(FCS_BYTES + 1)) |-> crc_valid[merge_word.fcs_slot])
  else $error("vt_tx_enc: FCS result missing at merge");
`endif

endmodule
