// Capture front end: ring space and frame byte writes from the decoder's words.
module vt_cap_front
  import vt_pkg::*;
  import vt_cap_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  rx_word_t                    i_word,
    // run control
    input  logic                        i_run,
    input  logic       [     TAG_W-1:0] i_tag,
    input  logic                        i_restart,
    // verilator lint_off UNUSEDSIGNAL
    // Depths and trigger classes belong to the record stage.
    input  cap_cfg_t                    i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [  CREDIT_W-1:0] i_credits,
    output logic       [           1:0] o_alloc,
    output logic       [           2:0] o_skip_word,
    // ring writes
    output logic                        o_col_we     [COL_N],
    output logic       [RING_COL_W-1:0] o_col_addr   [COL_N],
    output logic       [     COL_W-1:0] o_col_data   [COL_N],
    // first frame end of each word
    output logic                        o_entry_valid,
    output cap_entry_t                  o_entry
);

  localparam int POS_W = 4;  // bytes of a column, 0 to 8
  localparam int COL_IDX_W = 3;  // column of a word, 0 to 4
  localparam logic [WORD_POS_W-1:0] WORD_END = WORD_POS_W'(WORD_BYTES);

  // FRAMES OF THE WORD
  // Only two frames of a word can reach the ring: the first to end in it and
  // the one running into the next word. Frames ending after the first are
  // only counted.
  logic                 first_valid;
  logic                 first_new;  // started in this word
  logic [COL_IDX_W-1:0] first_col;  // first data column in this word
  logic                 open_valid;
  logic                 open_new;
  logic [COL_IDX_W-1:0] open_col;
  logic                 in_first                                     [COL_N];
  logic                 in_open                                      [COL_N];
  logic [    POS_W-1:0] col_nbytes                                   [COL_N];
  logic [   FCOL_W-1:0] col_fcol                                     [COL_N];
  logic [    POS_W-1:0] col_keep                                     [COL_N];
  logic [   FCOL_W-1:0] slice_col;
  logic [          2:0] slice_rem;

  assign slice_col = i_cfg.slice[LEN_W-1:3];
  assign slice_rem = i_cfg.slice[2:0];

  always_comb begin
    first_valid = i_word.valid && i_word.end_valid;
    first_new   = i_word.end_start != '0;
    first_col   = COL_IDX_W'(i_word.end_start >> 3);
    open_valid  = i_word.valid && i_word.open;
    open_new    = i_word.open_len < LEN_W'(WORD_BYTES);
    open_col    = open_new ? COL_IDX_W'(COL_N) - COL_IDX_W'(i_word.open_len[4:3]) : '0;

    for (int col = 0; col < COL_N; col++) begin
      in_first[col] = first_valid && (i_word.end_start <= WORD_POS_W'(COL_BYTES * col)) &&
          (i_word.end_pos > WORD_POS_W'(COL_BYTES * col));
      in_open[col] = open_valid && (COL_IDX_W'(col) >= open_col);
      if (in_first[col]) begin
        col_nbytes[col] = (i_word.end_pos >= WORD_POS_W'(COL_BYTES * (col + 1))) ?
            POS_W'(COL_BYTES) : POS_W'(i_word.end_pos - WORD_POS_W'(COL_BYTES * col));
        col_fcol[col] = i_word.end_base[LEN_W-1:3] + FCOL_W'(col) - FCOL_W'(first_col);
      end else if (in_open[col]) begin
        col_nbytes[col] = POS_W'(COL_BYTES);
        col_fcol[col]   = i_word.open_len[LEN_W-1:3] + FCOL_W'(col) - FCOL_W'(COL_N);
      end else begin
        col_nbytes[col] = '0;
        col_fcol[col]   = '0;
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
  logic                 wd_valid_r;
  logic [   MII_DW-1:0] wd_data_r;
  logic                 wd_first_valid_r;
  logic                 wd_first_new_r;
  logic [COL_IDX_W-1:0] wd_first_col_r;
  logic                 wd_open_valid_r;
  logic                 wd_open_new_r;
  logic [COL_IDX_W-1:0] wd_open_col_r;
  logic [          2:0] wd_later_r;
  logic                 wd_in_first_r    [COL_N];
  logic                 wd_in_open_r     [COL_N];
  logic [    POS_W-1:0] wd_nbytes_r      [COL_N];
  logic [   FCOL_W-1:0] wd_fcol_r        [COL_N];
  logic [    POS_W-1:0] wd_keep_r        [COL_N];
  logic                 wd_run_r;
  logic [    TAG_W-1:0] wd_tag_r;
  logic                 wd_restart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_valid_r       <= 1'b0;
      wd_first_valid_r <= 1'b0;
      wd_open_valid_r  <= 1'b0;
      wd_in_first_r    <= '{default: 1'b0};
      wd_in_open_r     <= '{default: 1'b0};
      wd_run_r         <= 1'b0;
      wd_tag_r         <= '0;
      wd_restart_r     <= 1'b0;
    end else begin
      wd_valid_r       <= i_word.valid;
      wd_first_valid_r <= first_valid;
      wd_open_valid_r  <= open_valid;
      wd_in_first_r    <= in_first;
      wd_in_open_r     <= in_open;
      wd_run_r         <= i_run;
      wd_tag_r         <= i_tag;
      wd_restart_r     <= i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    wd_data_r      <= i_word.data;
    wd_first_new_r <= first_new;
    wd_first_col_r <= first_col;
    wd_open_new_r  <= open_new;
    wd_open_col_r  <= open_col;
    wd_later_r     <= i_word.end_later;
    wd_nbytes_r    <= col_nbytes;
    wd_fcol_r      <= col_fcol;
    wd_keep_r      <= col_keep;
  end

  // RING SPACE
  // A new frame takes a credit and its two header columns where it starts.
  // The frame open at the word start keeps what it was given then. The kept
  // columns of one frame in a word are consecutive, so each frame's columns
  // follow its own base address.
  logic                  cur_credit_r;
  logic                  cur_busy_r;
  logic [     TAG_W-1:0] cur_tag_r;
  logic [RING_COL_W-1:0] cur_pos_r;
  logic [RING_COL_W-1:0] wcol_r;

  logic                  cur_write;
  logic                  first_credit;
  logic                  first_busy;
  logic                  first_write;
  logic                  open_credit;
  logic                  open_busy;
  logic                  open_write;
  logic [RING_COL_W-1:0] first_pos;
  logic [RING_COL_W-1:0] first_base;
  logic [RING_COL_W-1:0] open_pos;
  logic [RING_COL_W-1:0] open_base;
  logic [RING_COL_W-1:0] wcol;
  logic [           2:0] first_cols;
  logic [           2:0] open_cols;
  logic                  col_we       [COL_N];
  logic [RING_COL_W-1:0] col_addr     [COL_N];

  assign cur_write = cur_credit_r && (cur_tag_r == wd_tag_r);

  always_comb begin
    first_pos = wd_restart_r ? '0 : wcol_r;
    first_credit = wd_first_valid_r && wd_first_new_r && wd_run_r && (i_credits != '0);
    first_busy = wd_first_valid_r && wd_first_new_r && wd_run_r && (i_credits == '0);
    first_write = wd_run_r && (wd_first_new_r ? first_credit : cur_write);
    first_base = first_pos + (first_credit ? RING_COL_W'(HDR_COLS) : '0);

    first_cols = '0;
    for (int col = 0; col < COL_N; col++) begin
      if (wd_in_first_r[col] && first_write && (wd_keep_r[col] != '0)) begin
        first_cols = first_cols + 1'b1;
      end
    end

    open_pos = first_base + RING_COL_W'(first_cols);
    open_credit = wd_open_valid_r && wd_open_new_r && wd_run_r &&
        (i_credits > CREDIT_W'(first_credit));
    open_busy = wd_open_valid_r && wd_open_new_r && wd_run_r && !open_credit;
    open_write = wd_run_r && (wd_open_new_r ? open_credit : cur_write);
    open_base = open_pos + (open_credit ? RING_COL_W'(HDR_COLS) : '0);

    open_cols = '0;
    for (int col = 0; col < COL_N; col++) begin
      col_we[col]   = 1'b0;
      col_addr[col] = '0;
      if (wd_in_first_r[col]) begin
        col_we[col]   = first_write && (wd_keep_r[col] != '0);
        col_addr[col] = first_base + RING_COL_W'(col) - RING_COL_W'(wd_first_col_r);
      end else if (wd_in_open_r[col]) begin
        col_we[col]   = open_write && (wd_keep_r[col] != '0);
        col_addr[col] = open_base + RING_COL_W'(col) - RING_COL_W'(wd_open_col_r);
      end
      if (wd_in_open_r[col] && col_we[col]) begin
        open_cols = open_cols + 1'b1;
      end
    end

    wcol = open_base + RING_COL_W'(open_cols);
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
        cur_credit_r <= open_credit;
        cur_busy_r   <= open_busy;
        cur_tag_r    <= wd_tag_r;
        cur_pos_r    <= open_pos;
      end
    end
  end

  assign o_alloc = 2'(first_credit) + 2'(open_credit);
  assign o_skip_word = (wd_valid_r && wd_run_r) ? wd_later_r : '0;

  // WRITE STAGE
  cap_entry_t                  first_entry;
  logic                        wr_valid_r;
  logic                        wr_we_r          [COL_N];
  logic       [RING_COL_W-1:0] wr_addr_r        [COL_N];
  logic       [     POS_W-1:0] wr_keep_r        [COL_N];
  logic       [     POS_W-1:0] wr_nbytes_r      [COL_N];
  logic       [    FCOL_W-1:0] wr_fcol_r        [COL_N];
  logic                        wr_first_r       [COL_N];  // column of the first frame to end
  logic                        wr_open_r        [COL_N];  // column of the frame running on
  logic       [    MII_DW-1:0] wr_data_r;
  logic                        wr_entry_valid_r;
  cap_entry_t                  wr_entry_r;
  logic                        wr_first_old_r;
  logic                        wr_open_valid_r;
  logic                        wr_open_old_r;

  always_comb begin
    first_entry = '0;
    if (!wd_first_new_r) begin
      first_entry.credit = cur_credit_r;
      first_entry.busy   = cur_busy_r;
      first_entry.tag    = cur_tag_r;
      first_entry.pos    = cur_pos_r;
    end else begin
      first_entry.credit = first_credit;
      first_entry.busy   = first_busy;
      first_entry.tag    = wd_tag_r;
      first_entry.pos    = first_pos;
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
      wr_entry_valid_r <= wd_first_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r       <= col_addr;
    wr_keep_r       <= wd_keep_r;
    wr_nbytes_r     <= wd_nbytes_r;
    wr_fcol_r       <= wd_fcol_r;
    wr_data_r       <= wd_data_r;
    wr_entry_r      <= first_entry;
    wr_first_old_r  <= !wd_first_new_r;
    wr_open_valid_r <= wd_open_valid_r;
    wr_open_old_r   <= !wd_open_new_r;
    for (int col = 0; col < COL_N; col++) begin
      wr_first_r[col] <= wd_in_first_r[col];
      wr_open_r[col]  <= wd_in_open_r[col];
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
  logic ended_match;
  logic running_match;

  always_comb begin
    ended_match   = wr_first_old_r ? match_r : 1'b1;
    running_match = wr_open_old_r ? match_r : 1'b1;
    for (int col = 0; col < COL_N; col++) begin
      if (wr_first_r[col] && !col_match[col]) begin
        ended_match = 1'b0;
      end
      if (wr_open_r[col] && !col_match[col]) begin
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
    o_entry.match = ended_match;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) CREDIT_W'(o_alloc) <= i_credits)
  else $error("vt_cap_front: more records started than credits");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_valid |-> (i_word.end_start <= i_word.end_pos) && (i_word.end_pos <= WORD_END))
  else $error("vt_cap_front: first frame ends outside the word or before its data");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_valid && !open_new |-> !first_valid && (i_word.end_later == '0))
  else $error("vt_cap_front: a frame runs through a word that ends another");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_valid && first_new |-> i_word.end_base == '0)
  else $error("vt_cap_front: a frame started in this word has earlier bytes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word.valid && !i_word.end_valid |-> i_word.end_later == '0)
  else $error("vt_cap_front: a later frame end without a first");
  for (genvar col = 0; col < COL_N; col++) begin : g_col_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(in_first[col] && in_open[col]))
    else $error("vt_cap_front: a column in two frames");
    for (genvar other = col + 1; other < COL_N; other++) begin : g_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_col_we[col] && o_col_we[other] |-> o_col_addr[col] != o_col_addr[other])
      else $error("vt_cap_front: two columns on one ring address");
    end
  end
`endif

endmodule
