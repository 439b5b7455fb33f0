// Receive frame delineation over MII words, with the FCS engine feed.
module vt_rx_dec_delin
  import vt_pkg::*;
#(
    parameter  int LANE_N = 2,   // frame ends reported per word
    localparam int POS_W  = 6,   // byte position in a word, 0 to 32
    localparam int GAP_W  = 16,
    localparam int ENG_N  = 2
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic   [MII_DW-1:0] i_data,
    input  logic   [MII_CW-1:0] i_ctrl,
    input  rx_ts_t              i_col_ts        [ COL_N],
    // frame ends, lane 0 first
    output logic                o_valid,
    output logic   [MII_DW-1:0] o_data,
    output logic                o_end_valid     [LANE_N],
    output logic                o_end_code      [LANE_N],
    output logic   [ POS_W-1:0] o_end_pos       [LANE_N],
    output logic   [ POS_W-1:0] o_end_data_start[LANE_N],
    output logic   [ LEN_W-1:0] o_end_len_base  [LANE_N],
    output logic   [ GAP_W-1:0] o_end_gap       [LANE_N],
    output rx_ts_t              o_end_ts        [LANE_N],
    output logic                o_end_engine    [LANE_N],
    output logic                o_end_eof_prev  [LANE_N],
    output logic                o_end_dropped,
    output logic                o_open,                    // a frame runs into the next word
    output logic   [ LEN_W-1:0] o_open_len,
    // FCS engine feed
    output logic                o_eng_valid     [ ENG_N],
    output logic                o_eng_sof       [ ENG_N],
    output logic                o_eng_eof       [ ENG_N],
    output logic   [       4:0] o_eng_first     [ ENG_N],
    output logic   [       4:0] o_eng_last      [ ENG_N]
);

  localparam int SLOT_N = 2 * COL_N;  // per column: the open frame, then a new one
  localparam int COL_POS_W = 4;  // 0 to 8, 8 meaning none
  localparam logic [COL_POS_W-1:0] COL_NONE = COL_POS_W'(COL_BYTES);
  localparam logic [LEN_W-1:0] LEN_LIMIT = LEN_W'(16383);
  localparam logic [LEN_W-1:0] LIMIT_COL_LEN = LEN_LIMIT - LEN_W'(COL_BYTES - 1);
  localparam logic [GAP_W-1:0] GAP_MAX = '1;

  // The column stage, where i_col_ts is read, is the third register from the
  // receive port, so its word left the port RX_STAMP_LAG cycles ago.
  localparam int STAMP_STAGE = 3;

  if (STAMP_STAGE != RX_STAMP_LAG) begin : g_stamp_lag
    $error("vt_rx_dec_delin: column times expected %0d cycles after the port", STAMP_STAGE);
  end

  // BYTE CLASSES
  logic              class_valid_r;
  logic [MII_DW-1:0] class_data_r;
  logic [MII_CW-1:0] class_ctrl_r;
  logic [MII_CW-1:0] class_term_r;
  logic [ COL_N-1:0] class_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_valid_r <= 1'b0;
    end else begin
      class_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    class_data_r <= i_data;
    class_ctrl_r <= i_ctrl;
    for (int index = 0; index < WORD_BYTES; index++) begin
      class_term_r[index] <= i_ctrl[index] && (i_data[8*index+:8] == CC_TERM);
    end
    for (int col = 0; col < COL_N; col++) begin
      class_start_r[col] <= i_ctrl[COL_BYTES*col] && (i_data[8*COL_BYTES*col+:8] == CC_START);
    end
  end

  // COLUMN SUMMARY
  logic [COL_POS_W-1:0] first_ctrl[COL_N];
  logic                 first_term[COL_N];
  logic [COL_POS_W-1:0] pre_ctrl  [COL_N];

  always_comb begin
    for (int col = 0; col < COL_N; col++) begin
      first_ctrl[col] = COL_NONE;
      first_term[col] = 1'b0;
      pre_ctrl[col]   = COL_NONE;
      for (int index = COL_BYTES - 1; index >= 0; index--) begin
        if (class_ctrl_r[COL_BYTES*col+index]) begin
          first_ctrl[col] = COL_POS_W'(index);
          first_term[col] = class_term_r[COL_BYTES*col+index];
          if (index > 0) begin
            pre_ctrl[col] = COL_POS_W'(index);
          end
        end
      end
    end
  end

  logic                 col_valid_r;
  logic [   MII_DW-1:0] col_data_r;
  logic [COL_POS_W-1:0] col_first_ctrl_r[COL_N];
  logic                 col_first_term_r[COL_N];
  logic [COL_POS_W-1:0] col_pre_ctrl_r  [COL_N];
  logic [    COL_N-1:0] col_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_valid_r <= 1'b0;
    end else begin
      col_valid_r <= class_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    col_data_r       <= class_data_r;
    col_first_ctrl_r <= first_ctrl;
    col_first_term_r <= first_term;
    col_pre_ctrl_r   <= pre_ctrl;
    col_start_r      <= class_start_r;
  end

  // The next word's byte 0 is already in the class stage. A control character
  // there ends the open frame, so its last byte is known to be in this word and
  // the FCS engine gets its end one word early.
  logic next_ctrl0;

  assign next_ctrl0 = class_valid_r && class_ctrl_r[0];

  // FRAME STATE
  logic               open_r;  // a frame is in its data bytes at the word start
  logic               fresh_r;  // and column 0 is its first data column
  logic               has_engine_r;  // engine taken, end not yet sent
  logic               eof_sent_r;  // end sent early, frame ends at byte 0
  logic               engine_r;
  logic               next_engine_r;
  logic   [LEN_W-1:0] len_word_r;  // data bytes of the open frame before this word
  logic   [COL_N-1:0] limit_r;  // and it reaches 16,383 bytes in this column
  logic   [GAP_W-1:0] gap_word_r;  // bytes from the last frame end to this word
  rx_ts_t             open_ts_r;
  logic   [GAP_W-1:0] open_gap_r;

  // GAP AT EACH COLUMN
  logic   [GAP_W-1:0] gap_run                                                      [COL_N+1];

  always_comb begin
    for (int col = 0; col <= COL_N; col++) begin
      if ({1'b0, gap_word_r} + (GAP_W + 1)'(COL_BYTES * col) > (GAP_W + 1)'(GAP_MAX)) begin
        gap_run[col] = GAP_MAX;
      end else begin
        gap_run[col] = gap_word_r + GAP_W'(COL_BYTES * col);
      end
    end
  end

  // COLUMN WALK
  // Each column can end the frame that is open at its start and then end a new
  // frame in its own preamble, so a word has eight end slots in order.
  logic             slot_valid       [SLOT_N];
  logic             slot_code        [SLOT_N];
  logic [POS_W-1:0] slot_pos         [SLOT_N];
  logic             slot_old         [SLOT_N];
  logic [      1:0] slot_col         [SLOT_N];
  logic [POS_W-1:0] slot_start       [SLOT_N];
  logic             slot_engine      [SLOT_N];
  logic             slot_eof_prev    [SLOT_N];
  logic [GAP_W-1:0] start_gap        [ COL_N];

  logic             walk_open;
  logic             walk_fresh;
  logic             walk_old;
  logic [      1:0] walk_col;
  logic             walk_has_engine;
  logic             walk_engine;
  logic             walk_next_engine;
  logic             walk_end_seen;
  logic [POS_W-1:0] walk_end_pos;
  logic             walk_limit;
  logic             end_here;
  logic [POS_W-1:0] end_pos;
  logic             eng_sof          [ ENG_N];
  logic             eng_eof          [ ENG_N];
  logic [      4:0] eng_first        [ ENG_N];
  logic [      4:0] eng_last         [ ENG_N];
  logic             eng_busy         [ ENG_N];
  logic             sof_clash;

  always_comb begin
    walk_open        = open_r;
    walk_fresh       = fresh_r;
    walk_old         = open_r;
    walk_col         = '0;
    walk_has_engine  = has_engine_r;
    walk_engine      = engine_r;
    walk_next_engine = next_engine_r;
    walk_end_seen    = 1'b0;
    walk_end_pos     = '0;
    sof_clash        = 1'b0;
    for (int engine = 0; engine < ENG_N; engine++) begin
      eng_busy[engine]  = open_r && has_engine_r && (engine_r == 1'(engine));
      eng_sof[engine]   = 1'b0;
      eng_eof[engine]   = 1'b0;
      eng_first[engine] = '0;
      eng_last[engine]  = '0;
    end

    for (int col = 0; col < COL_N; col++) begin
      slot_valid[2*col]      = 1'b0;
      slot_code[2*col]       = 1'b0;
      slot_pos[2*col]        = '0;
      slot_old[2*col]        = walk_old;
      slot_col[2*col]        = walk_col;
      slot_start[2*col]      = walk_old ? '0 : POS_W'(COL_BYTES * (int'(walk_col) + 1));
      slot_engine[2*col]     = walk_engine;
      slot_eof_prev[2*col]   = 1'b0;
      slot_valid[2*col+1]    = 1'b0;
      slot_code[2*col+1]     = 1'b1;
      slot_pos[2*col+1]      = POS_W'(COL_BYTES * col) + POS_W'(col_pre_ctrl_r[col]);
      slot_old[2*col+1]      = 1'b0;
      slot_col[2*col+1]      = 2'(col);
      slot_start[2*col+1]    = slot_pos[2*col+1];
      slot_engine[2*col+1]   = 1'b0;
      slot_eof_prev[2*col+1] = 1'b0;
      start_gap[col]         = gap_run[col];

      // open frame
      end_here               = 1'b0;
      end_pos                = POS_W'(COL_BYTES * col) + POS_W'(col_first_ctrl_r[col]);
      walk_limit             = walk_old && limit_r[col];
      if (walk_open) begin
        if (walk_fresh && (col_first_ctrl_r[col] != '0)) begin
          if (eng_sof[walk_next_engine] || eng_busy[walk_next_engine]) begin
            sof_clash = 1'b1;
          end
          eng_sof[walk_next_engine]   = 1'b1;
          eng_first[walk_next_engine] = 5'(COL_BYTES * col);
          walk_has_engine             = 1'b1;
          walk_engine                 = walk_next_engine;
          walk_next_engine            = !walk_next_engine;
        end
        if (walk_limit && (col_first_ctrl_r[col] >= COL_POS_W'(COL_BYTES - 1))) begin
          end_here = 1'b1;
          end_pos = POS_W'(COL_BYTES * col + COL_BYTES - 1);
          slot_code[2*col] = 1'b1;
        end else if (col_first_ctrl_r[col] != COL_NONE) begin
          end_here = 1'b1;
          slot_code[2*col] = !col_first_term_r[col];
        end
        walk_fresh = 1'b0;
      end
      if (end_here) begin
        slot_valid[2*col]  = 1'b1;
        slot_pos[2*col]    = end_pos;
        slot_engine[2*col] = walk_engine;
        if (walk_has_engine) begin
          eng_eof[walk_engine]  = 1'b1;
          eng_last[walk_engine] = 5'(end_pos - POS_W'(1));
        end else if (col == 0 && eof_sent_r) begin
          slot_eof_prev[2*col] = 1'b1;
        end
        walk_open       = 1'b0;
        walk_has_engine = 1'b0;
        walk_end_seen   = 1'b1;
        walk_end_pos    = end_pos;
      end

      // new frame at byte 0
      if (col_start_r[col] && !walk_open) begin
        if (walk_end_seen) begin
          start_gap[col] = GAP_W'(POS_W'(COL_BYTES * col) - walk_end_pos);
        end
        walk_old        = 1'b0;
        walk_col        = 2'(col);
        walk_has_engine = 1'b0;
        if (col_pre_ctrl_r[col] != COL_NONE) begin
          slot_valid[2*col+1] = 1'b1;
          walk_open           = 1'b0;
          walk_end_seen       = 1'b1;
          walk_end_pos        = slot_pos[2*col+1];
        end else begin
          walk_open  = 1'b1;
          walk_fresh = 1'b1;
        end
      end
    end

    // frame running into the next word
    if (walk_open && walk_has_engine && next_ctrl0) begin
      eng_eof[walk_engine]  = 1'b1;
      eng_last[walk_engine] = 5'(WORD_BYTES - 1);
    end
  end

  // LANES
  logic       lane_valid[LANE_N];
  logic [2:0] lane_slot [LANE_N];
  logic       dropped;

  always_comb begin
    int count;
    count   = 0;
    dropped = 1'b0;
    for (int lane = 0; lane < LANE_N; lane++) begin
      lane_valid[lane] = 1'b0;
      lane_slot[lane]  = '0;
    end
    for (int slot = 0; slot < SLOT_N; slot++) begin
      if (slot_valid[slot]) begin
        if (count < LANE_N) begin
          lane_valid[count] = 1'b1;
          lane_slot[count]  = 3'(slot);
        end else begin
          dropped = 1'b1;
        end
        count++;
      end
    end
  end

  // STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= 1'b0;
      fresh_r       <= 1'b0;
      has_engine_r  <= 1'b0;
      eof_sent_r    <= 1'b0;
      engine_r      <= 1'b0;
      next_engine_r <= 1'b0;
      len_word_r    <= '0;
      limit_r       <= '0;
      gap_word_r    <= GAP_MAX;
    end else if (col_valid_r) begin
      open_r        <= walk_open;
      fresh_r       <= walk_open && walk_fresh;
      has_engine_r  <= walk_open && walk_has_engine && !next_ctrl0;
      eof_sent_r    <= walk_open && walk_has_engine && next_ctrl0;
      engine_r      <= walk_engine;
      next_engine_r <= walk_next_engine;
      if (walk_open) begin
        len_word_r <= walk_old ? len_word_r + LEN_W'(WORD_BYTES) :
            LEN_W'(WORD_BYTES - COL_BYTES * (int'(walk_col) + 1));
      end
      // The limit is found a word ahead, off the column walk. A frame started
      // in this word is too short to reach it in the next one.
      for (int col = 0; col < COL_N; col++) begin
        limit_r[col] <= walk_open && walk_old &&
            (len_word_r == LIMIT_COL_LEN - LEN_W'(WORD_BYTES + COL_BYTES * col));
      end
      if (walk_end_seen) begin
        gap_word_r <= GAP_W'(WORD_BYTES) - GAP_W'(walk_end_pos);
      end else begin
        gap_word_r <= gap_run[COL_N];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_valid_r && walk_open && !walk_old) begin
      open_ts_r  <= i_col_ts[walk_col];
      open_gap_r <= start_gap[walk_col];
    end
  end

  // OUTPUT REGISTERS
  logic                word_valid_r;
  logic   [MII_DW-1:0] word_data_r;
  logic                end_valid_r     [LANE_N];
  logic                end_code_r      [LANE_N];
  logic   [ POS_W-1:0] end_pos_r       [LANE_N];
  logic   [ POS_W-1:0] end_data_start_r[LANE_N];
  logic   [ LEN_W-1:0] end_len_base_r  [LANE_N];
  logic   [ GAP_W-1:0] end_gap_r       [LANE_N];
  rx_ts_t              end_ts_r        [LANE_N];
  logic                end_engine_r    [LANE_N];
  logic                end_eof_prev_r  [LANE_N];
  logic                end_dropped_r;
  logic                eng_valid_r     [ ENG_N];
  logic                eng_sof_r       [ ENG_N];
  logic                eng_eof_r       [ ENG_N];
  logic   [       4:0] eng_first_r     [ ENG_N];
  logic   [       4:0] eng_last_r      [ ENG_N];

  // END RECORDS
  logic                lane_old        [LANE_N];
  logic   [       1:0] lane_col        [LANE_N];

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      lane_old[lane] = slot_old[lane_slot[lane]];
      lane_col[lane] = slot_col[lane_slot[lane]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r  <= 1'b0;
      end_valid_r   <= '{default: 1'b0};
      end_dropped_r <= 1'b0;
      eng_valid_r   <= '{default: 1'b0};
    end else begin
      word_valid_r  <= col_valid_r;
      end_dropped_r <= col_valid_r && dropped;
      for (int lane = 0; lane < LANE_N; lane++) begin
        end_valid_r[lane] <= col_valid_r && lane_valid[lane];
      end
      for (int engine = 0; engine < ENG_N; engine++) begin
        eng_valid_r[engine] <= col_valid_r && (eng_sof[engine] || eng_busy[engine]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    word_data_r <= col_data_r;
    for (int lane = 0; lane < LANE_N; lane++) begin
      end_code_r[lane]       <= slot_code[lane_slot[lane]];
      end_pos_r[lane]        <= slot_pos[lane_slot[lane]];
      end_data_start_r[lane] <= slot_start[lane_slot[lane]];
      end_len_base_r[lane]   <= lane_old[lane] ? len_word_r : '0;
      end_gap_r[lane]        <= lane_old[lane] ? open_gap_r : start_gap[lane_col[lane]];
      end_ts_r[lane]         <= lane_old[lane] ? open_ts_r : i_col_ts[lane_col[lane]];
      end_engine_r[lane]     <= slot_engine[lane_slot[lane]];
      end_eof_prev_r[lane]   <= slot_eof_prev[lane_slot[lane]];
    end
    for (int engine = 0; engine < ENG_N; engine++) begin
      eng_sof_r[engine]   <= eng_sof[engine];
      eng_eof_r[engine]   <= eng_eof[engine];
      eng_first_r[engine] <= eng_first[engine];
      eng_last_r[engine]  <= eng_last[engine];
    end
  end

  // OUTPUTS
  assign o_valid = word_valid_r;
  assign o_data = word_data_r;
  assign o_end_valid = end_valid_r;
  assign o_end_code = end_code_r;
  assign o_end_pos = end_pos_r;
  assign o_end_data_start = end_data_start_r;
  assign o_end_len_base = end_len_base_r;
  assign o_end_gap = end_gap_r;
  assign o_end_ts = end_ts_r;
  assign o_end_engine = end_engine_r;
  assign o_end_eof_prev = end_eof_prev_r;
  assign o_end_dropped = end_dropped_r;
  // The frame state is written with the output registers, so it already
  // describes the word at the outputs.
  assign o_open = open_r;
  assign o_open_len = len_word_r;
  assign o_eng_valid = eng_valid_r;
  assign o_eng_sof = eng_sof_r;
  assign o_eng_eof = eng_eof_r;
  assign o_eng_first = eng_first_r;
  assign o_eng_last = eng_last_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_valid_r |-> !sof_clash)
  else $error("vt_rx_dec_delin: two frames on one FCS engine");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !col_valid_r |=> !o_end_valid[0] && !o_end_valid[1])
  else $error("vt_rx_dec_delin: frame end from an empty word");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_valid_r && open_r |-> !fresh_r || !has_engine_r)
  else $error("vt_rx_dec_delin: engine held by a frame without data");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_valid_r && eof_sent_r |-> col_first_ctrl_r[0] == '0)
  else $error("vt_rx_dec_delin: early end without a control character");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_valid_r && open_r |-> len_word_r <= LIMIT_COL_LEN)
  else $error("vt_rx_dec_delin: frame past the length limit");
  for (genvar slot = 0; slot < SLOT_N; slot += 2) begin : g_slot_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        col_valid_r && slot_valid[slot] && slot_old[slot] |-> open_r)
    else $error("vt_rx_dec_delin: frame end without a start");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        col_valid_r && slot_valid[slot] |-> slot_pos[slot] >= slot_start[slot])
    else $error("vt_rx_dec_delin: frame ends before its data");
  end
`endif

endmodule
