// Launch gate, port rule with deficit idle count, and column placement.
module vt_tx_enc_launch
  import vt_pkg::*;
  import vt_tx_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input stime_t i_stime,
    input logic [7:0] i_ipg,
    input logic [4:0] i_half_count,
    input logic [HALF_W-1:0] i_half_first,
    input logic [HALF_W-1:0] i_half_second,
    output logic [1:0] o_half_pop,
    input logic i_info_valid,
    input enc_info_t i_info,
    input logic [NS_W-1:0] i_info_ns_prev,
    input frame_desc_t i_desc,  // launch descriptor of the head frame
    input gate_time_t i_gate_time,
    input logic [GATE_NUM_W-1:0] i_gate_free,  // gated frames numbered below it are freed
    output logic o_info_pop,
    input logic i_frame_ready,
    output placed_word_t o_word,
    output start_t o_start,  // frame started by the placement stage
    output logic o_gate_launch
);

  localparam int DIC_W = 4;  // one spare bit so the bound check can fail
  localparam int END_CNT_W = 11;  // signed words to the previous terminate
  localparam int GAP_SMALL_W = 9;  // terminate lane plus the gap, rounded
  localparam logic signed [END_CNT_W-1:0] END_FLOOR = -END_CNT_W'(16);
  localparam logic signed [END_CNT_W-1:0] END_WORD_SKIP = END_CNT_W'(2);
  localparam int KEY_LEAD_BYTES = WORD_BYTES * (LAUNCH_LEAD + 2);
  localparam stime_t KEY_LEAD = stime_t'(KEY_LEAD_BYTES);
  localparam int KEY_HI_W = STIME_W - 5;  // words of schedule time
  localparam int PREAMBLE_LAST = PREAMBLE_BYTES - 1;
  localparam int HALF_SHIFT = $clog2(HALF_BYTES);
  localparam logic signed [SIG_OFF_W-1:0] SIG_GONE = -SIG_OFF_W'(SIG_BYTES);
  localparam logic signed [SIG_OFF_W-1:0] CSUM_GONE = -SIG_OFF_W'(2);
  localparam logic signed [SIG_OFF_W-1:0] WORD_SPAN = SIG_OFF_W'(WORD_BYTES);

  if (LAUNCH_LEAD + 1 != TX_GATE_LEAD) begin : g_gate_lead
    $error("vt_tx_enc_launch: the gate view is not the time of the next decision's word");
  end

  // DECISION STAGE

  // Open frame
  logic                          cur_act_r;
  logic                          cur_act_nxt;
  logic        [      REM_W-1:0] cur_rem_r;  // wire bytes left, terminate included
  logic        [      REM_W-1:0] cur_rem_nxt;
  logic        [ HALF_CNT_W-1:0] cur_halves_r;  // halves not yet taken
  logic        [ HALF_CNT_W-1:0] cur_halves_nxt;
  logic        [            1:0] cur_col_r;  // start column
  logic        [            1:0] cur_col_nxt;
  logic                          cur_slot_r;
  logic                          cur_slot_nxt;
  logic                          cur_sof_r;  // data starts in the next word
  logic                          cur_sof_nxt;
  logic                          slot_r;
  logic                          slot_nxt;

  // Port rule
  logic                          prev_r;  // a previous frame exists
  logic                          prev_nxt;
  logic                          cand_calc_r;  // previous terminate found this cycle
  logic                          cand_calc_nxt;
  logic signed [  END_CNT_W-1:0] end_left_r;  // words from this word to the terminate word
  logic signed [  END_CNT_W-1:0] end_left_nxt;
  logic        [            4:0] end_lane_r;  // lane of the previous terminate
  logic        [            4:0] end_lane_nxt;
  logic                          cand_here_r;  // candidate in this word
  logic                          cand_here_nxt;
  logic        [            1:0] cand_col_r;
  logic        [            1:0] cand_col_nxt;
  logic                          cand_past_r;
  logic                          cand_past_nxt;
  logic        [      DIC_W-1:0] dic_cand_r;  // DIC if the frame starts at the candidate
  logic        [      DIC_W-1:0] dic_cand_nxt;
  logic        [      DIC_W-1:0] dic_r;
  logic        [      DIC_W-1:0] dic_nxt;
  logic        [            1:0] last_col_r;  // start column of the last launch
  logic        [      LEN_W-1:0] last_len_r;

  // Key status of the head frame for the next word
  stime_t                        key_base_r;
  logic        [   KEY_HI_W-1:0] key_hi;
  logic        [   KEY_HI_W-1:0] base_hi;
  logic        [   KEY_HI_W-1:0] base_half;  // half the key space behind base_hi
  logic                          key_same;
  logic                          key_past;
  logic                          key_valid_r;
  logic                          key_valid_nxt;
  logic                          key_future_r;
  logic                          key_future_nxt;
  logic        [            1:0] key_col_r;
  logic        [            1:0] key_col_nxt;
  logic        [            2:0] key_ceil;

  // Time-of-day gate of the head frame for the next word
  logic        [      COL_N-1:0] gate_ge;  // column time at or after the key
  logic        [            1:0] gate_col;
  logic                          gate_launch_r;
  logic                          gate_freed;  // the head starts without its gate

  // Decision
  logic                          cur_pop;
  logic                          cand_allow;
  logic        [            1:0] cand_min_col;
  logic                          key_allow;
  logic                          launch;
  logic        [            1:0] start_col;
  logic                          at_cand;
  logic        [ HALF_CNT_W-1:0] new_halves;

  // Candidate arithmetic
  logic        [      REM_W-1:0] end_rel;
  logic signed [  END_CNT_W-1:0] end_base;
  logic        [GAP_SMALL_W-1:0] gap_rel;
  logic        [            2:0] gap_frac;
  logic        [GAP_SMALL_W-1:0] cand_rel;
  logic signed [  END_CNT_W-1:0] cand_words;
  logic        [        DIC_W:0] dic_sum;
  logic        [        DIC_W:0] dic_pad;
  logic        [            7:0] ipg_eff;

  // Decision register
  typedef struct packed {
    logic        cur_valid;
    logic [5:0]  cur_rem;
    logic [1:0]  cur_col;
    logic        cur_pop;
    logic        cur_slot;
    logic        cur_sof;
    logic        new_valid;
    logic [1:0]  new_col;
    logic        new_slot;
    enc_info_t   new_info;
    frame_desc_t new_desc;
  } decision_t;

  decision_t              dec_nxt;
  decision_t              dec_r;
  logic      [HALF_W-1:0] dec_first_r;
  logic      [HALF_W-1:0] dec_second_r;

  // CANDIDATE STATUS
  assign cur_pop = cur_act_r && (cur_halves_r != '0);
  assign cand_allow = !cand_calc_r && (!prev_r || cand_past_r || cand_here_r);
  assign cand_min_col = (prev_r && !cand_past_r) ? cand_col_r : 2'd0;
  assign key_allow = key_valid_r && !key_future_r;
  assign launch = cand_allow && key_allow && i_info_valid && i_frame_ready;
  assign start_col = (key_col_r > cand_min_col) ? key_col_r : cand_min_col;
  assign at_cand = prev_r && !cand_past_r && (start_col == cand_col_r);
  assign new_halves = HALF_CNT_W'((i_info.len - LEN_W'(FCS_BYTES) + LEN_W'(HALF_BYTES - 1)) >>
                                  HALF_SHIFT);

  // PORT RULE
  // The terminate of a launched frame is placed in the cycle after the
  // launch, relative to the launch word. The next frame cannot start before
  // the second word after it. The candidate is then worked out again every
  // cycle for the next word from the terminate and the gap, so that a
  // PORT_IPG write during a long frame reaches the frame behind it.
  assign ipg_eff = (i_ipg < 8'(PORT_IPG_MIN)) ? 8'(PORT_IPG_MIN) : i_ipg;
  assign end_rel = REM_W'(last_col_r) * REM_W'(COL_BYTES) + REM_W'(PREAMBLE_BYTES) + REM_W'(last_len_r);

  always_comb begin
    if (cand_calc_r) begin
      end_base     = END_CNT_W'(end_rel >> 5) - END_WORD_SKIP;
      end_lane_nxt = end_rel[4:0];
    end else begin
      end_base     = end_left_r - 1'b1;
      end_lane_nxt = end_lane_r;
    end
    end_left_nxt = (end_base < END_FLOOR) ? END_FLOOR : end_base;
  end

  assign gap_rel  = GAP_SMALL_W'(end_lane_nxt) + GAP_SMALL_W'(ipg_eff);
  assign gap_frac = gap_rel[2:0];
  assign dic_sum  = {1'b0, dic_r} + (DIC_W + 1)'(gap_frac);
  assign dic_pad  = (DIC_W + 1)'(COL_BYTES) - (DIC_W + 1)'(gap_frac);

  always_comb begin
    cand_rel     = gap_rel;
    dic_cand_nxt = dic_r;
    if (gap_frac == '0) begin
      cand_rel     = gap_rel;
      dic_cand_nxt = dic_r;
    end else if (dic_sum <= (DIC_W + 1)'(DIC_MAX)) begin
      cand_rel     = {gap_rel[GAP_SMALL_W-1:3], 3'b000};
      dic_cand_nxt = dic_sum[DIC_W-1:0];
    end else begin
      cand_rel     = {gap_rel[GAP_SMALL_W-1:3], 3'b000} + GAP_SMALL_W'(COL_BYTES);
      dic_cand_nxt = ({1'b0, dic_r} > dic_pad) ? DIC_W'({1'b0, dic_r} - dic_pad) : '0;
    end
    cand_words    = end_base + END_CNT_W'(cand_rel >> 5);
    cand_here_nxt = (cand_words == '0);
    cand_past_nxt = (cand_words < 0);
    cand_col_nxt  = cand_rel[4:3];
  end

  // KEY STATUS
  // The head's key is compared one cycle early against the time of the next
  // word, so the decision itself only looks at registered flags. The word's
  // schedule time is a multiple of 32, so the modular compare splits into
  // the key's byte in the word and a compare of whole words. A key is behind
  // the word when it lies in the half of the word space below it, which two
  // magnitude compares find without a subtraction.
  assign key_hi = i_info.key[STIME_W-1:5];
  assign base_hi = key_base_r[STIME_W-1:5];
  assign base_half = base_hi ^ {1'b1, (KEY_HI_W - 1)'(0)};
  assign key_same = (key_hi == base_hi);
  assign key_past = base_hi[KEY_HI_W-1] ? ((key_hi >= base_half) && (key_hi < base_hi)) :
      ((key_hi >= base_half) || (key_hi < base_hi));
  assign key_ceil = 3'((6'(i_info.key[4:0]) + 6'd7) >> 3);

  always_comb begin
    key_valid_nxt  = i_info_valid && !launch;
    key_future_nxt = 1'b0;
    key_col_nxt    = 2'd0;
    if (key_past || (key_same && (i_info.key[4:0] == '0))) begin
      key_col_nxt = 2'd0;
    end else if (!key_same || key_ceil[2]) begin
      key_future_nxt = 1'b1;
    end else begin
      key_col_nxt = key_ceil[1:0];
    end

    if (i_info.tod_gate && !gate_freed) begin
      if (!gate_ge[COL_N-1]) begin
        key_future_nxt = 1'b1;
      end else if (gate_col > key_col_nxt) begin
        key_col_nxt = gate_col;
      end
    end
  end

  // TIME-OF-DAY GATE
  // A column of the gate view can carry up to 10^9 + 450 ns in the seconds of
  // column 0, so it is also compared with the key as counted from the second
  // before. The three cases below are exact for any column below 2 * 10^9 ns.
  // Nanoseconds and fraction are compared apart, so that no compare chain
  // runs the whole width. Seconds wrap, so the key's second is behind when
  // it lies in the half of the seconds range below the column's.
  always_comb begin
    logic [SEC_W-1:0] sec_half;
    logic             sec_after;
    logic             sec_same;
    logic             sec_before;
    logic [   NS_W:0] col_ns;
    logic             frac_ge;
    logic             ge_same;
    logic             ge_before;

    sec_half = i_info.tod_key.sec ^ {1'b1, (SEC_W - 1)'(0)};
    sec_after = i_info.tod_key.sec[SEC_W-1] ?
        ((i_gate_time.sec > i_info.tod_key.sec) || (i_gate_time.sec < sec_half)) :
        ((i_gate_time.sec > i_info.tod_key.sec) && (i_gate_time.sec < sec_half));
    sec_same = (i_gate_time.sec == i_info.tod_key.sec);
    sec_before = (i_gate_time.sec_next == i_info.tod_key.sec);
    for (int col = 0; col < COL_N; col++) begin
      col_ns = i_gate_time.col[col].ns[i_gate_time.col[col].carry];
      frac_ge = (i_gate_time.col[col].frac >= i_info.tod_key.frac);
      ge_same = (col_ns > {1'b0, i_info.tod_key.ns}) ||
          ((col_ns == {1'b0, i_info.tod_key.ns}) && frac_ge);
      ge_before = (col_ns > {1'b0, i_info_ns_prev}) ||
          ((col_ns == {1'b0, i_info_ns_prev}) && frac_ge);
      gate_ge[col] = sec_after || (sec_same && ge_same) || (sec_before && ge_before);
    end

    if (gate_ge[0]) begin
      gate_col = 2'd0;
    end else if (gate_ge[1]) begin
      gate_col = 2'd1;
    end else if (gate_ge[2]) begin
      gate_col = 2'd2;
    end else begin
      gate_col = 2'd3;
    end
  end

  // NEXT STATE
  always_comb begin
    cur_act_nxt    = cur_act_r;
    cur_rem_nxt    = cur_rem_r;
    cur_halves_nxt = cur_halves_r;
    cur_col_nxt    = cur_col_r;
    cur_slot_nxt   = cur_slot_r;
    cur_sof_nxt    = 1'b0;
    slot_nxt       = slot_r;
    prev_nxt       = prev_r;
    cand_calc_nxt  = 1'b0;
    dic_nxt        = dic_r;

    if (cur_act_r) begin
      if (cur_rem_r <= REM_W'(WORD_BYTES)) begin
        cur_act_nxt = 1'b0;
      end
      cur_rem_nxt    = cur_rem_r - REM_W'(WORD_BYTES);
      cur_halves_nxt = cur_halves_r - HALF_CNT_W'(cur_pop);
    end

    if (cand_calc_r) begin
      prev_nxt = 1'b1;
    end

    if (launch) begin
      cur_act_nxt = 1'b1;
      cur_rem_nxt    = REM_W'(i_info.len) + REM_W'(PREAMBLE_BYTES + 1 - WORD_BYTES) +
          REM_W'(start_col) * REM_W'(COL_BYTES);
      cur_halves_nxt = new_halves - HALF_CNT_W'(start_col != 2'd3);
      cur_col_nxt = start_col;
      cur_slot_nxt = slot_r;
      cur_sof_nxt = (start_col == 2'd3);
      slot_nxt = !slot_r;
      cand_calc_nxt = 1'b1;
      dic_nxt = at_cand ? dic_cand_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_act_r    <= 1'b0;
      cur_rem_r    <= '0;
      cur_halves_r <= '0;
      cur_col_r    <= '0;
      cur_slot_r   <= 1'b0;
      cur_sof_r    <= 1'b0;
      slot_r       <= 1'b0;
      prev_r       <= 1'b0;
      cand_calc_r  <= 1'b0;
      end_left_r   <= '0;
      end_lane_r   <= '0;
      cand_here_r  <= 1'b0;
      cand_col_r   <= '0;
      cand_past_r  <= 1'b0;
      dic_cand_r   <= '0;
      dic_r        <= '0;
      last_col_r   <= '0;
      last_len_r   <= '0;
      key_valid_r  <= 1'b0;
      key_future_r <= 1'b0;
      key_col_r    <= '0;
      key_base_r   <= '0;
    end else begin
      cur_act_r    <= cur_act_nxt;
      cur_rem_r    <= cur_rem_nxt;
      cur_halves_r <= cur_halves_nxt;
      cur_col_r    <= cur_col_nxt;
      cur_slot_r   <= cur_slot_nxt;
      cur_sof_r    <= cur_sof_nxt;
      slot_r       <= slot_nxt;
      prev_r       <= prev_nxt;
      cand_calc_r  <= cand_calc_nxt;
      end_left_r   <= end_left_nxt;
      end_lane_r   <= end_lane_nxt;
      cand_here_r  <= cand_here_nxt;
      cand_col_r   <= cand_col_nxt;
      cand_past_r  <= cand_past_nxt;
      dic_cand_r   <= dic_cand_nxt;
      dic_r        <= dic_nxt;
      if (launch) begin
        last_col_r <= start_col;
        last_len_r <= i_info.len;
      end
      key_valid_r  <= key_valid_nxt;
      key_future_r <= key_future_nxt;
      key_col_r    <= key_col_nxt;
      key_base_r   <= i_stime + KEY_LEAD;
    end
  end

  assign o_half_pop = 2'(cur_pop) + 2'(launch && (start_col != 2'd3));
  assign o_info_pop = launch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_launch_r <= 1'b0;
    end else begin
      gate_launch_r <= launch && i_info.tod_gate;
    end
  end

  // FREED GATED FRAMES
  // Gated frames are numbered in launch order, as the scheduler numbers them
  // in release order. The flags for the head's number and the next one are
  // registered, and a gated launch in the last cycle selects the second.
  logic [GATE_NUM_W-1:0] gate_num_r;  // gated frames launched
  logic [GATE_NUM_W-1:0] free_now;
  logic [GATE_NUM_W-1:0] free_next;
  logic                  freed_now_r;
  logic                  freed_next_r;

  assign free_now   = i_gate_free - gate_num_r;
  assign free_next  = free_now - 1'b1;
  assign gate_freed = gate_launch_r ? freed_next_r : freed_now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_num_r   <= '0;
      freed_now_r  <= 1'b0;
      freed_next_r <= 1'b0;
    end else begin
      gate_num_r   <= gate_num_r + GATE_NUM_W'(launch && i_info.tod_gate);
      freed_now_r  <= (free_now != '0) && !free_now[GATE_NUM_W-1];
      freed_next_r <= (free_next != '0) && !free_next[GATE_NUM_W-1];
    end
  end

  assign o_gate_launch = gate_launch_r;

  // DECISION REGISTER
  always_comb begin
    dec_nxt           = '0;
    dec_nxt.cur_valid = cur_act_r;
    dec_nxt.cur_rem   = (cur_rem_r > REM_W'(63)) ? 6'd63 : cur_rem_r[5:0];
    dec_nxt.cur_col   = cur_col_r;
    dec_nxt.cur_pop   = cur_pop;
    dec_nxt.cur_slot  = cur_slot_r;
    dec_nxt.cur_sof   = cur_sof_r;
    dec_nxt.new_valid = launch;
    dec_nxt.new_col   = start_col;
    dec_nxt.new_slot  = slot_r;
    dec_nxt.new_info  = i_info;
    dec_nxt.new_desc  = i_desc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r <= '0;
    end else begin
      dec_r <= dec_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_first_r  <= i_half_first;
    dec_second_r <= i_half_second;
  end

  // PLACEMENT STAGE

  logic         [   HALF_W-1:0] prev_half_r;
  logic         [   HALF_W-1:0] prev_half_nxt;
  logic         [   HALF_W-1:0] new_half;
  logic         [          4:0] cur_shift;  // lane of the open frame's next data byte
  logic         [          5:0] new_shift;
  logic                         sig_act_r                                             [SLOT_N];
  logic                         sig_act_nxt                                           [SLOT_N];
  logic signed  [SIG_OFF_W-1:0] sig_off_r                                             [SLOT_N];
  logic signed  [SIG_OFF_W-1:0] sig_off_nxt                                           [SLOT_N];
  logic                         fcs_err_r                                             [SLOT_N];
  logic                         fcs_err_nxt                                           [SLOT_N];
  logic                         csum_act_r                                            [SLOT_N];
  logic                         csum_act_nxt                                          [SLOT_N];
  logic signed  [SIG_OFF_W-1:0] csum_off_r                                            [SLOT_N];
  logic signed  [SIG_OFF_W-1:0] csum_off_nxt                                          [SLOT_N];
  logic signed  [SIG_OFF_W-1:0] new_sig_off;
  logic signed  [SIG_OFF_W-1:0] new_csum_off;
  placed_word_t                 place_nxt;
  logic         [   MII_DW-1:0] lane_data;
  logic         [   MII_CW-1:0] lane_ctrl;
  placed_word_t                 place_r;

  assign cur_shift = 5'({dec_r.cur_col + 2'd1, 3'b000});
  assign new_shift = 6'(dec_r.new_col) * 6'(COL_BYTES) + 6'(COL_BYTES);
  assign new_half = dec_r.cur_pop ? dec_second_r : dec_first_r;
  assign new_sig_off = SIG_OFF_W'(new_shift) + SIG_OFF_W'(dec_r.new_desc.sig_pos);
  assign new_csum_off = SIG_OFF_W'(new_shift) + SIG_OFF_W'(dec_r.new_desc.csum_pos);

  // LANES
  always_comb begin
    logic [5:0] from_end;
    logic [5:0] new_lane;
    logic [4:0] cur_byte;  // byte of the open frame's halves, modulo a half
    logic [4:0] new_byte;

    lane_data = idle_word().data;
    lane_ctrl = '1;

    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      from_end = dec_r.cur_rem - 6'(lane) - 6'd1;
      new_lane = 6'(lane) - 6'(dec_r.new_col) * 6'(COL_BYTES);
      cur_byte = 5'(lane) - cur_shift;
      new_byte = 5'(6'(lane) - new_shift);
      if (dec_r.cur_valid && (6'(lane) < dec_r.cur_rem)) begin
        if (from_end == '0) begin
          lane_data[8*lane+:8] = CC_TERM;
        end else if (from_end <= 6'(FCS_BYTES)) begin
          lane_data[8*lane+:8] = 8'h00;
          lane_ctrl[lane]      = 1'b0;
        end else if (5'(lane) < cur_shift) begin
          lane_data[8*lane+:8] = prev_half_r[8*cur_byte+:8];
          lane_ctrl[lane]      = 1'b0;
        end else begin
          lane_data[8*lane+:8] = dec_first_r[8*cur_byte+:8];
          lane_ctrl[lane]      = 1'b0;
        end
      end else if (dec_r.new_valid && (6'(lane) >= 6'(dec_r.new_col) * 6'(COL_BYTES))) begin
        if (new_lane == '0) begin
          lane_data[8*lane+:8] = CC_START;
        end else if (new_lane < 6'(PREAMBLE_LAST)) begin
          lane_data[8*lane+:8] = PREAMBLE_BYTE;
          lane_ctrl[lane]      = 1'b0;
        end else if (new_lane == 6'(PREAMBLE_LAST)) begin
          lane_data[8*lane+:8] = SFD_BYTE;
          lane_ctrl[lane]      = 1'b0;
        end else begin
          lane_data[8*lane+:8] = new_half[8*new_byte+:8];
          lane_ctrl[lane]      = 1'b0;
        end
      end
    end
  end

  // NOTES AND SLOT STATE
  always_comb begin
    logic signed [SIG_OFF_W-1:0] off;
    logic signed [SIG_OFF_W-1:0] field_off;

    off            = '0;
    field_off      = '0;
    place_nxt      = '0;
    place_nxt.data = lane_data;
    place_nxt.ctrl = lane_ctrl;
    prev_half_nxt  = prev_half_r;
    for (int slot = 0; slot < SLOT_N; slot++) begin
      sig_act_nxt[slot] = sig_act_r[slot];
      sig_off_nxt[slot] = sig_off_r[slot];
      fcs_err_nxt[slot] = fcs_err_r[slot];
      csum_act_nxt[slot] = csum_act_r[slot];
      csum_off_nxt[slot] = csum_off_r[slot];
      place_nxt.slot[slot] = '0;
    end

    // Open frame
    if (dec_r.cur_valid) begin
      off = sig_off_r[dec_r.cur_slot];
      place_nxt.slot[dec_r.cur_slot].crc_valid = (dec_r.cur_rem >= 6'(FCS_BYTES + 2));
      place_nxt.slot[dec_r.cur_slot].sof = dec_r.cur_sof;
      place_nxt.slot[dec_r.cur_slot].first = '0;
      place_nxt.slot[dec_r.cur_slot].eof = (dec_r.cur_rem >= 6'(FCS_BYTES + 2)) &&
          (dec_r.cur_rem <= 6'(WORD_BYTES + FCS_BYTES + 1));
      place_nxt.slot[dec_r.cur_slot].last = 5'(dec_r.cur_rem - 6'(FCS_BYTES + 2));
      place_nxt.slot[dec_r.cur_slot].sig_here = sig_act_r[dec_r.cur_slot] &&
          (off > SIG_GONE) && (off < WORD_SPAN);
      place_nxt.slot[dec_r.cur_slot].sig_off = LANE_OFF_W'(off);
      sig_off_nxt[dec_r.cur_slot] = off - WORD_SPAN;
      if (off - WORD_SPAN <= SIG_GONE) begin
        sig_act_nxt[dec_r.cur_slot] = 1'b0;
      end
      field_off = csum_off_r[dec_r.cur_slot];
      place_nxt.slot[dec_r.cur_slot].csum_here = csum_act_r[dec_r.cur_slot] &&
          (field_off > CSUM_GONE) && (field_off < WORD_SPAN);
      place_nxt.slot[dec_r.cur_slot].csum_off = LANE_OFF_W'(field_off);
      csum_off_nxt[dec_r.cur_slot] = field_off - WORD_SPAN;
      if (field_off - WORD_SPAN <= CSUM_GONE) begin
        csum_act_nxt[dec_r.cur_slot] = 1'b0;
      end
      place_nxt.fcs_valid = (dec_r.cur_rem >= 6'd2) &&
          (dec_r.cur_rem <= 6'(WORD_BYTES + FCS_BYTES));
      place_nxt.fcs_rem = dec_r.cur_rem;
      place_nxt.fcs_slot = dec_r.cur_slot;
      place_nxt.fcs_err = fcs_err_r[dec_r.cur_slot];
      if (dec_r.cur_pop) begin
        prev_half_nxt = dec_first_r;
      end
    end

    // Starting frame
    if (dec_r.new_valid) begin
      place_nxt.slot[dec_r.new_slot].crc_valid = (dec_r.new_col != 2'd3);
      place_nxt.slot[dec_r.new_slot].sof = 1'b1;
      place_nxt.slot[dec_r.new_slot].first = 5'(new_shift);
      place_nxt.slot[dec_r.new_slot].sig_here = dec_r.new_desc.sig_valid &&
          (new_sig_off < WORD_SPAN);
      place_nxt.slot[dec_r.new_slot].sig_off = LANE_OFF_W'(new_sig_off);
      sig_act_nxt[dec_r.new_slot] = dec_r.new_desc.sig_valid;
      sig_off_nxt[dec_r.new_slot] = new_sig_off - WORD_SPAN;
      fcs_err_nxt[dec_r.new_slot] = dec_r.new_info.fcs_err;
      // The checksum field is never in the start word, whose sum is not
      // ready when it is patched.
      csum_act_nxt[dec_r.new_slot] = (dec_r.new_desc.csum_kind != L4_NONE);
      csum_off_nxt[dec_r.new_slot] = new_csum_off - WORD_SPAN;
      place_nxt.evt.valid = 1'b1;
      place_nxt.evt.len = dec_r.new_info.len;
      place_nxt.evt.fcs_err = dec_r.new_info.fcs_err;
      place_nxt.csum_skip = dec_r.new_desc.csum_skip;
      if (dec_r.new_col != 2'd3) begin
        prev_half_nxt = new_half;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_r <= idle_word();
      for (int slot = 0; slot < SLOT_N; slot++) begin
        sig_act_r[slot]  <= 1'b0;
        sig_off_r[slot]  <= '0;
        fcs_err_r[slot]  <= 1'b0;
        csum_act_r[slot] <= 1'b0;
        csum_off_r[slot] <= '0;
      end
    end else begin
      place_r <= place_nxt;
      for (int slot = 0; slot < SLOT_N; slot++) begin
        sig_act_r[slot]  <= sig_act_nxt[slot];
        sig_off_r[slot]  <= sig_off_nxt[slot];
        fcs_err_r[slot]  <= fcs_err_nxt[slot];
        csum_act_r[slot] <= csum_act_nxt[slot];
        csum_off_r[slot] <= csum_off_nxt[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    prev_half_r <= prev_half_nxt;
  end

  assign o_word = place_r;

  always_comb begin
    o_start.valid = dec_r.new_valid;
    o_start.col   = dec_r.new_col;
    o_start.slot  = dec_r.new_slot;
    o_start.desc  = dec_r.new_desc;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic halves_ok;
  logic [COL_N-1:0] gate_ge_r;
  logic gate_freed_r;

  always_ff @(posedge i_clk) begin
    gate_ge_r    <= gate_ge;
    gate_freed_r <= gate_freed;
  end
  stime_t launch_pos;
  stime_t launch_late;
  stime_t launch_due;

  assign launch_pos = key_base_r - stime_t'(WORD_BYTES) + stime_t'(start_col) * stime_t'(COL_BYTES);
  assign launch_late = launch_pos - i_info.key;
  assign launch_due = key_base_r - stime_t'(COL_BYTES) - i_info.key;

  // The sop row brings two halves and the frame's info in one push, so the
  // first two halves of the head frame are always there with its info.
  assign halves_ok = i_half_count >= 5'd2 + 5'(cur_pop);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) dic_r <= DIC_W'(DIC_MAX))
  else $error("vt_tx_enc_launch: DIC out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> !launch_late[STIME_W-1])
  else $error("vt_tx_enc_launch: frame launched before its key");
  // A frame due by the last column of the word, held since the word before,
  // starts in it when the port rule allows.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_info_valid && !launch
  ) && i_info_valid && i_frame_ready && !i_info.tod_gate && cand_allow &&
      !launch_due[STIME_W-1] |-> launch)
  else $error("vt_tx_enc_launch: frame due and free not launched");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch && i_info.tod_gate &&
      !gate_freed_r |-> gate_ge_r[start_col])
  else $error("vt_tx_enc_launch: gated frame launched before its time-of-day key");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch && cur_act_r |->
      (int'(cur_rem_r) <= COL_BYTES * int'(start_col)))
  else $error("vt_tx_enc_launch: start inside the open frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> halves_ok)
  else $error("vt_tx_enc_launch: launch without its first halves");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_pop |-> (i_half_count != '0))
  else $error("vt_tx_enc_launch: half underrun");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |->
      (i_info.len >= LEN_W'(FRAME_MIN)) && (i_info.len <= LEN_W'(FRAME_MAX)))
  else $error("vt_tx_enc_launch: frame length out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_act_r && (cur_rem_r <=
      REM_W'(WORD_BYTES)) |-> (cur_halves_r <= HALF_CNT_W'(1)))
  else $error("vt_tx_enc_launch: frame ended with halves left");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_r.new_valid &&
      (dec_r.new_desc.csum_kind != L4_NONE) |-> (new_csum_off >= WORD_SPAN))
  else $error("vt_tx_enc_launch: checksum field in the start word");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_r.new_valid &&
      (dec_r.new_desc.csum_kind != L4_NONE) |-> (32'(dec_r.new_desc.csum_pos) + 2 <= 32'(dec_r.new_info.len) - FCS_BYTES))
  else $error("vt_tx_enc_launch: checksum field past the frame data");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_r.new_valid &&
      dec_r.new_desc.sig_valid |-> (32'(dec_r.new_desc.sig_pos) + SIG_BYTES <= 32'(dec_r.new_info.len) - FCS_BYTES))
  else $error("vt_tx_enc_launch: signature past the frame data");

  // A slot stops tracking its checksum field in the word after the field's
  // last byte, and the field is never in the start word.
  for (genvar slot = 0; slot < SLOT_N; slot++) begin : g_csum_track
    assert property (@(posedge i_clk) disable iff (!i_rst_n) csum_act_r[slot] |->
        (csum_off_r[slot] > CSUM_GONE))
    else $error("vt_tx_enc_launch: checksum field tracked past its last byte");
  end
`endif

endmodule
