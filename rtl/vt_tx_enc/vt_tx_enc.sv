// Transmit MII encoder: FIFO, launch gate, DIC, timestamp patch and FCS.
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
    output logic o_gate_launch
);

  // The patch stage, the FCS engines, the merge and the output register must
  // fit in TX_STAMP_LEAD cycles. Spare cycles are padded ahead of the engines.
  localparam int STAMP_PAD = TX_STAMP_LEAD - CRC_LAT - 2;
  localparam logic signed [LANE_OFF_W-1:0] TS_END = LANE_OFF_W'($bits(ts_t) / 8);
  localparam logic signed [LANE_OFF_W-1:0] CRC_START = LANE_OFF_W'(SIG_CRC_SPAN);
  localparam logic signed [LANE_OFF_W-1:0] CRC_END = LANE_OFF_W'(SIG_BYTES);

  if (STAMP_PAD < 0) begin : g_lead_short
    $error("vt_tx_enc: TX_STAMP_LEAD too small for the FCS latency");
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
  placed_word_t              place_word;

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
      .o_frame_ready (frame_ready)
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
      .i_gate_time   (i_gate_time),
      .i_gate_free   (i_gate_free),
      .o_info_pop    (info_pop),
      .i_frame_ready (frame_ready),
      .o_word        (place_word),
      .o_gate_launch (o_gate_launch)
  );

  // TIMESTAMP PATCH
  // This stage samples i_col_ts, exactly TX_STAMP_LEAD cycles before the port.
  // The stamp term of the signature CRC is linear in the stamp, so it is
  // formed from one constant mask per CRC bit. Each bit is then a balanced XOR
  // tree rather than the serial chain of the bit-wise form.
  typedef logic [31:0][63:0] stamp_mask_t;

  function automatic stamp_mask_t stamp_crc_masks();
    stamp_mask_t masks;
    logic [31:0] column;
    masks = '0;
    for (int index = 0; index < 64; index++) begin
      column = crc32_sig_ts_delta(64'(1) << index);
      for (int row = 0; row < 32; row++) begin
        masks[row][index] = column[row];
      end
    end
    return masks;
  endfunction

  localparam stamp_mask_t STAMP_CRC_MASK = stamp_crc_masks();

  function automatic logic [31:0] stamp_crc(input logic [63:0] stamp);
    logic [31:0] crc;
    for (int row = 0; row < 32; row++) begin
      crc[row] = ^(stamp & STAMP_CRC_MASK[row]);
    end
    return crc;
  endfunction

  function automatic logic [63:0] sig_ts_bytes(input ts_t ts);
    logic [63:0] bytes;
    for (int index = 0; index < 4; index++) begin
      bytes[8*index+:8]     = ts.sec[8*(3-index)+:8];
      bytes[8*(4+index)+:8] = ts.ns[8*(3-index)+:8];
    end
    return bytes;
  endfunction

  logic         [63:0] stamp_r    [SLOT_N];
  logic         [31:0] sig_crc_r  [SLOT_N];
  logic         [63:0] stamp_use  [SLOT_N];
  logic         [31:0] sig_crc_use[SLOT_N];
  placed_word_t        patch_nxt;
  placed_word_t        patch_r;

  always_comb begin
    for (int slot = 0; slot < SLOT_N; slot++) begin
      stamp_use[slot]   = stamp_r[slot];
      sig_crc_use[slot] = sig_crc_r[slot];
      if (place_word.slot[slot].ts_take) begin
        stamp_use[slot]   = sig_ts_bytes(i_col_ts[place_word.slot[slot].ts_col]);
        sig_crc_use[slot] = place_word.slot[slot].sig_part ^ stamp_crc(stamp_use[slot]);
      end
    end
  end

  always_comb begin
    logic signed [LANE_OFF_W-1:0] index;

    patch_nxt = place_word;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      for (int slot = 0; slot < SLOT_N; slot++) begin
        index = LANE_OFF_W'(lane) - place_word.slot[slot].sig_off;
        if (place_word.slot[slot].sig_here && (index >= 0) && (index < TS_END)) begin
          patch_nxt.data[8*lane+:8] = stamp_use[slot][8*index[2:0]+:8];
        end else if (place_word.slot[slot].sig_here && (index >= CRC_START) &&
                     (index < CRC_END)) begin
          patch_nxt.data[8*lane+:8] = sig_crc_use[slot][8*index[1:0]+:8];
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

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOT_N; slot++) begin
      if (place_word.slot[slot].ts_take) begin
        stamp_r[slot]   <= stamp_use[slot];
        sig_crc_r[slot] <= sig_crc_use[slot];
      end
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
      open_r     <= 1'b0;
    end else begin
      out_data_r <= merge_data;
      out_ctrl_r <= merge_word.ctrl;
      out_evt_r  <= merge_word.evt;
      open_r     <= open_nxt;
    end
  end

  assign o_mii_data = out_data_r;
  assign o_mii_ctrl = out_ctrl_r;
  assign o_evt      = out_evt_r;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_word.fcs_valid &&
      (merge_word.fcs_rem > 6'(FCS_BYTES + 1)) |-> crc_valid[merge_word.fcs_slot])
  else $error("vt_tx_enc: FCS result missing at merge");
`endif

endmodule
