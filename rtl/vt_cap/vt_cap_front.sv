// Capture front end: ring space and frame byte writes from the decoder's words.
module vt_cap_front
  import vt_pkg::*;
  import vt_cap_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  rx_word_t                      i_word,
    // run control
    input  logic                          i_run,
    input  logic         [     TAG_W-1:0] i_tag,
    input  logic                          i_restart,
    // verilator lint_off UNUSEDSIGNAL
    // Depths and trigger classes belong to the record stage.
    input  cap_cfg_t                      i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [  CREDIT_W-1:0] i_credits,
    output logic         [   ALLOC_W-1:0] o_alloc,
    // ring writes
    output logic                          o_col_we     [COL_N],
    output logic         [RING_COL_W-1:0] o_col_addr   [COL_N],
    output logic         [     COL_W-1:0] o_col_data   [COL_N],
    // frames that end in the word
    output logic                          o_entry_valid,
    output cap_entries_t                  o_entry
);

  localparam int LANE_N = STAT_LANES;
  localparam int POS_W = 4;  // bytes of a column, 0 to 8
  localparam int COL_IDX_W = 3;  // column of a word, 0 to 4
  localparam int FROM_W = 2;  // column of a start character
  localparam int OFFSET_W = 4;  // ring columns taken in one word, 0 to 8
  localparam logic [WORD_POS_W-1:0] WORD_END = WORD_POS_W'(WORD_BYTES);

  // FRAMES OF THE WORD
  // Every frame that starts in the word starts in byte 0 of a column and takes
  // its ring space there, in column order. Only lane 0 and the frame running
  // into the next word can have begun in an earlier word.
  logic                 lane_valid [LANE_N];
  logic                 lane_old   [LANE_N];
  logic [   FROM_W-1:0] lane_from  [LANE_N];
  logic [COL_IDX_W-1:0] lane_col   [LANE_N];  // first data column
  logic                 open_valid;
  logic                 open_new;
  logic [COL_IDX_W-1:0] open_col;
  logic [   FROM_W-1:0] open_from;
  logic [    COL_N-1:0] start;
  logic                 col_data   [ COL_N];
  logic                 col_old    [ COL_N];
  logic [   FROM_W-1:0] col_from   [ COL_N];
  logic [   LANE_N-1:0] col_lane   [ COL_N];
  logic                 col_open   [ COL_N];
  logic [    POS_W-1:0] col_nbytes [ COL_N];
  logic [   FCOL_W-1:0] col_fcol   [ COL_N];
  logic [    POS_W-1:0] col_keep   [ COL_N];
  logic [   FCOL_W-1:0] slice_col;
  logic [          2:0] slice_rem;

  assign slice_col = i_cfg.slice[LEN_W-1:3];
  assign slice_rem = i_cfg.slice[2:0];

  always_comb begin
    start = '0;
    for (int lane = 0; lane < LANE_N; lane++) begin
      lane_valid[lane] = i_word.valid && i_word.end_valid[lane];
      lane_old[lane]   = (lane == 0) && (i_word.end_start[lane] == '0);
      // The byte before the first data byte lies in the start column, also
      // for a frame cut in its preamble.
      lane_from[lane]  = FROM_W'((i_word.end_start[lane] - 1'b1) >> 3);
      lane_col[lane]   = COL_IDX_W'(i_word.end_start[lane] >> 3);
      if (lane_valid[lane] && !lane_old[lane]) begin
        start[lane_from[lane]] = 1'b1;
      end
    end

    open_valid = i_word.valid && i_word.open;
    open_new   = i_word.open_len < LEN_W'(WORD_BYTES);
    open_col   = open_new ? COL_IDX_W'(COL_N) - COL_IDX_W'(i_word.open_len[4:3]) : '0;
    open_from  = FROM_W'(open_col - 1'b1);
    if (open_valid && open_new) begin
      start[open_from] = 1'b1;
    end

    for (int col = 0; col < COL_N; col++) begin
      col_data[col]   = 1'b0;
      col_old[col]    = 1'b0;
      col_from[col]   = '0;
      col_lane[col]   = '0;
      col_open[col]   = 1'b0;
      col_nbytes[col] = '0;
      col_fcol[col]   = '0;
      for (int lane = 0; lane < LANE_N; lane++) begin
        if (lane_valid[lane] && (i_word.end_start[lane] <= WORD_POS_W'(COL_BYTES * col)) &&
            (i_word.end_pos[lane] > WORD_POS_W'(COL_BYTES * col))) begin
          col_data[col] = 1'b1;
          col_old[col] = lane_old[lane];
          col_from[col] = lane_from[lane];
          col_lane[col][lane] = 1'b1;
          col_nbytes[col] = (i_word.end_pos[lane] >= WORD_POS_W'(COL_BYTES * (col + 1))) ?
              POS_W'(COL_BYTES) : POS_W'(i_word.end_pos[lane] - WORD_POS_W'(COL_BYTES * col));
          col_fcol[col] = ((lane == 0) ? i_word.end_base[LEN_W-1:3] : '0) + FCOL_W'(col) -
              FCOL_W'(lane_col[lane]);
        end
      end
      if (open_valid && (COL_IDX_W'(col) >= open_col)) begin
        col_data[col]   = 1'b1;
        col_old[col]    = !open_new;
        col_from[col]   = open_from;
        col_open[col]   = 1'b1;
        col_nbytes[col] = POS_W'(COL_BYTES);
        col_fcol[col]   = i_word.open_len[LEN_W-1:3] + FCOL_W'(col) - FCOL_W'(COL_N);
      end

      // frame bytes, cut at the slice
      if (col_fcol[col] < slice_col) begin
        col_keep[col] = col_nbytes[col];
      end else if ((col_fcol[col] == slice_col) && (col_nbytes[col] > POS_W'(slice_rem))) begin
        col_keep[col] = POS_W'(slice_rem);
      end else if (col_fcol[col] == slice_col) begin
        col_keep[col] = col_nbytes[col];
      end else begin
        col_keep[col] = '0;
      end
    end
  end

  // WORD STAGE
  // Run, run number and restart are sampled with the word, so a frame belongs
  // to the run in force when its start was four cycles past the receive port.
  // The configuration taken at ARM changes a cycle before the run does.
  logic              wd_valid_r;
  logic [MII_DW-1:0] wd_data_r;
  logic [ COL_N-1:0] wd_start_r;
  logic              wd_lane_valid_r [LANE_N];
  logic              wd_lane_old_r   [LANE_N];
  logic [FROM_W-1:0] wd_lane_from_r  [LANE_N];
  logic              wd_open_valid_r;
  logic              wd_open_new_r;
  logic [FROM_W-1:0] wd_open_from_r;
  logic              wd_col_data_r   [ COL_N];
  logic              wd_col_old_r    [ COL_N];
  logic [FROM_W-1:0] wd_col_from_r   [ COL_N];
  logic [LANE_N-1:0] wd_col_lane_r   [ COL_N];
  logic              wd_col_open_r   [ COL_N];
  logic [ POS_W-1:0] wd_nbytes_r     [ COL_N];
  logic [FCOL_W-1:0] wd_fcol_r       [ COL_N];
  logic [ POS_W-1:0] wd_keep_r       [ COL_N];
  logic              wd_run_r;
  logic [ TAG_W-1:0] wd_tag_r;
  logic              wd_restart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_valid_r      <= 1'b0;
      wd_start_r      <= '0;
      wd_lane_valid_r <= '{default: 1'b0};
      wd_open_valid_r <= 1'b0;
      wd_col_data_r   <= '{default: 1'b0};
      wd_run_r        <= 1'b0;
      wd_tag_r        <= '0;
      wd_restart_r    <= 1'b0;
    end else begin
      wd_valid_r      <= i_word.valid;
      wd_start_r      <= start;
      wd_lane_valid_r <= lane_valid;
      wd_open_valid_r <= open_valid;
      wd_col_data_r   <= col_data;
      wd_run_r        <= i_run;
      wd_tag_r        <= i_tag;
      wd_restart_r    <= i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    wd_data_r      <= i_word.data;
    wd_lane_old_r  <= lane_old;
    wd_lane_from_r <= lane_from;
    wd_open_new_r  <= open_new;
    wd_open_from_r <= open_from;
    wd_col_old_r   <= col_old;
    wd_col_from_r  <= col_from;
    wd_col_lane_r  <= col_lane;
    wd_col_open_r  <= col_open;
    wd_nbytes_r    <= col_nbytes;
    wd_fcol_r      <= col_fcol;
    wd_keep_r      <= col_keep;
  end

  // RING SPACE
  // A new frame takes a credit and its two header columns in the column of
  // its start character. The frame open at the word start keeps what it was
  // given then. Kept frame columns follow their header or the previous word,
  // so every column of the word lands at the base plus what the columns
  // before it took.
  logic                  cur_credit_r;
  logic                  cur_busy_r;
  logic [     TAG_W-1:0] cur_tag_r;
  logic [RING_COL_W-1:0] cur_pos_r;
  logic [RING_COL_W-1:0] wcol_r;

  logic                  cur_write;
  logic [RING_COL_W-1:0] base;
  logic                  start_credit [COL_N];
  logic                  start_busy   [COL_N];
  logic [RING_COL_W-1:0] col_pos      [COL_N];
  logic                  col_we       [COL_N];
  logic [RING_COL_W-1:0] wcol;
  logic [   ALLOC_W-1:0] alloc;

  assign cur_write = cur_credit_r && (cur_tag_r == wd_tag_r);
  assign base = wd_restart_r ? '0 : wcol_r;

  always_comb begin
    logic [ALLOC_W-1:0] started;
    logic [OFFSET_W-1:0] offset;
    logic owner_write;

    // credits in column order
    started = '0;
    alloc   = '0;
    for (int col = 0; col < COL_N; col++) begin
      start_credit[col] = wd_start_r[col] && wd_run_r && (CREDIT_W'(started) < i_credits);
      start_busy[col] = wd_start_r[col] && wd_run_r && !start_credit[col];
      started = started + ALLOC_W'(wd_start_r[col]);
      alloc = alloc + ALLOC_W'(start_credit[col]);
    end

    // column addresses
    offset = '0;
    for (int col = 0; col < COL_N; col++) begin
      owner_write  = wd_col_old_r[col] ? (wd_run_r && cur_write) : start_credit[wd_col_from_r[col]];
      col_we[col]  = wd_col_data_r[col] && owner_write && (wd_keep_r[col] != '0);
      col_pos[col] = base + RING_COL_W'(offset);
      if (start_credit[col]) begin
        offset = offset + OFFSET_W'(HDR_COLS);
      end else if (col_we[col]) begin
        offset = offset + 1'b1;
      end
    end
    wcol = base + RING_COL_W'(offset);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_credit_r <= 1'b0;
      cur_busy_r   <= 1'b0;
      cur_tag_r    <= '0;
      cur_pos_r    <= '0;
      wcol_r       <= '0;
    end else begin
      wcol_r <= wcol;
      if (wd_open_valid_r && wd_open_new_r) begin
        cur_credit_r <= start_credit[wd_open_from_r];
        cur_busy_r   <= start_busy[wd_open_from_r];
        cur_tag_r    <= wd_tag_r;
        cur_pos_r    <= col_pos[wd_open_from_r];
      end
    end
  end

  assign o_alloc = alloc;

  // WRITE STAGE
  cap_entries_t                  entry;
  logic                          wr_valid_r;
  logic                          wr_we_r          [ COL_N];
  logic         [RING_COL_W-1:0] wr_addr_r        [ COL_N];
  logic         [     POS_W-1:0] wr_keep_r        [ COL_N];
  logic         [     POS_W-1:0] wr_nbytes_r      [ COL_N];
  logic         [    FCOL_W-1:0] wr_fcol_r        [ COL_N];
  logic         [    LANE_N-1:0] wr_col_lane_r    [ COL_N];
  logic                          wr_col_open_r    [ COL_N];
  logic         [    MII_DW-1:0] wr_data_r;
  logic                          wr_entry_valid_r;
  cap_entries_t                  wr_entry_r;
  logic                          wr_lane_old_r    [LANE_N];
  logic                          wr_open_valid_r;
  logic                          wr_open_old_r;

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      entry[lane] = '0;
      if (wd_lane_old_r[lane]) begin
        entry[lane].credit = cur_credit_r;
        entry[lane].busy   = cur_busy_r;
        entry[lane].tag    = cur_tag_r;
        entry[lane].pos    = cur_pos_r;
      end else begin
        entry[lane].credit = start_credit[wd_lane_from_r[lane]];
        entry[lane].busy   = start_busy[wd_lane_from_r[lane]];
        entry[lane].tag    = wd_tag_r;
        entry[lane].pos    = col_pos[wd_lane_from_r[lane]];
      end
      if (!wd_lane_valid_r[lane]) begin
        entry[lane].credit = 1'b0;
        entry[lane].busy   = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r       <= 1'b0;
      wr_we_r          <= '{default: 1'b0};
      wr_entry_valid_r <= 1'b0;
    end else begin
      wr_valid_r       <= wd_valid_r;
      wr_we_r          <= col_we;
      wr_entry_valid_r <= wd_lane_valid_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r       <= col_pos;
    wr_keep_r       <= wd_keep_r;
    wr_nbytes_r     <= wd_nbytes_r;
    wr_fcol_r       <= wd_fcol_r;
    wr_data_r       <= wd_data_r;
    wr_entry_r      <= entry;
    wr_lane_old_r   <= wd_lane_old_r;
    wr_open_valid_r <= wd_open_valid_r;
    wr_open_old_r   <= !wd_open_new_r;
    for (int col = 0; col < COL_N; col++) begin
      wr_col_lane_r[col] <= wd_col_lane_r[col];
      wr_col_open_r[col] <= wd_col_open_r[col];
    end
  end

  // RING DATA
  // Bytes past the frame end or the slice are written as zero.
  always_comb begin
    for (int col = 0; col < COL_N; col++) begin
      o_col_we[col]   = wr_we_r[col];
      o_col_addr[col] = wr_addr_r[col];
      for (int index = 0; index < COL_BYTES; index++) begin
        o_col_data[col][8*index+:8] = (POS_W'(index) < wr_keep_r[col]) ?
            wr_data_r[8*(COL_BYTES*col+index)+:8] : 8'h00;
      end
    end
  end

  // FIELD MATCH
  // Each column is compared with the pattern bytes that fall on it. Bytes past
  // the frame end are left to the length check of the record stage.
  logic                     col_match  [COL_N];
  logic signed [FCOL_W+1:0] slot;
  logic        [       7:0] frame_byte;
  logic        [       7:0] slot_data;
  logic        [       7:0] slot_mask;

  always_comb begin
    for (int col = 0; col < COL_N; col++) begin
      col_match[col] = 1'b1;
      slot = $signed({2'b00, wr_fcol_r[col]}) - $signed({2'b00, i_cfg.match_col});
      for (int index = 0; index < COL_BYTES; index++) begin
        frame_byte = wr_data_r[8*(COL_BYTES*col+index)+:8];
        slot_data  = 8'h00;
        slot_mask  = 8'h00;
        for (int part = 0; part < SLOT_BYTES / COL_BYTES; part++) begin
          if (slot == (FCOL_W + 2)'(part)) begin
            slot_data = i_cfg.slot_data[COL_BYTES*part+index];
            slot_mask = i_cfg.slot_mask[COL_BYTES*part+index];
          end
        end
        if ((POS_W'(index) < wr_nbytes_r[col]) && (((frame_byte ^ slot_data) & slot_mask) != 8'h00)) begin
          col_match[col] = 1'b0;
        end
      end
    end
  end

  logic match_r;  // frame running on, columns so far
  logic ended_match[LANE_N];
  logic running_match;

  always_comb begin
    running_match = wr_open_old_r ? match_r : 1'b1;
    for (int lane = 0; lane < LANE_N; lane++) begin
      ended_match[lane] = wr_lane_old_r[lane] ? match_r : 1'b1;
    end
    for (int col = 0; col < COL_N; col++) begin
      for (int lane = 0; lane < LANE_N; lane++) begin
        if (wr_col_lane_r[col][lane] && !col_match[col]) begin
          ended_match[lane] = 1'b0;
        end
      end
      if (wr_col_open_r[col] && !col_match[col]) begin
        running_match = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= 1'b1;
    end else if (wr_valid_r) begin
      match_r <= wr_open_valid_r ? running_match : 1'b1;
    end
  end

  always_comb begin
    o_entry_valid = wr_entry_valid_r;
    o_entry       = wr_entry_r;
    for (int lane = 0; lane < LANE_N; lane++) begin
      o_entry[lane].match = ended_match[lane];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) CREDIT_W'(o_alloc) <= i_credits)
  else $error("vt_cap_front: more records started than credits");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_valid && !open_new |-> (i_word.end_valid == '0))
  else $error("vt_cap_front: a frame runs through a word that ends another");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid[0] && !lane_old[0] |-> i_word.end_base == '0)
  else $error("vt_cap_front: a frame started in this word has earlier bytes");
  for (genvar lane = 0; lane < LANE_N; lane++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_valid[lane] |-> (i_word.end_start[lane] <= i_word.end_pos[lane]) &&
        (i_word.end_pos[lane] <= WORD_END))
    else $error("vt_cap_front: a frame ends outside the word or before its data");
    if (lane > 0) begin : g_later
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lane_valid[lane] |-> lane_valid[lane-1] && !lane_old[lane] &&
          (i_word.end_start[lane] > i_word.end_pos[lane-1]))
      else $error("vt_cap_front: frame ends out of order");
    end
  end
  for (genvar col = 0; col < COL_N; col++) begin : g_col_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {col_lane[col], col_open[col], start[col]}
    ))
    else $error("vt_cap_front: a column in two frames");
    for (genvar other = col + 1; other < COL_N; other++) begin : g_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_col_we[col] && o_col_we[other] |-> o_col_addr[col] != o_col_addr[other])
      else $error("vt_cap_front: two columns on one ring address");
    end
  end
`endif

endmodule
