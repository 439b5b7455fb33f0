// Capture front end: frame delineation, ring space and frame byte writes.
module vt_cap_front
  import vt_pkg::*;
  import vt_cap_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [    MII_DW-1:0] i_mii_data,
    input  logic       [    MII_CW-1:0] i_mii_ctrl,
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

  localparam int POS_W = 4;  // byte position in a column, 8 meaning none
  localparam logic [POS_W-1:0] POS_NONE = POS_W'(COL_BYTES);
  localparam logic [POS_W-1:0] LIMIT_POS = POS_W'(COL_BYTES - 1);
  localparam logic [FCOL_W-1:0] FCOL_LAST = '1;
  localparam int FID_W = 3;  // 0 the frame open at the word start, c+1 started in column c

  // Column of a frame started in this word, from its frame number
  function automatic logic [1:0] slot_of(input logic [FID_W-1:0] fid);
    return 2'(fid - 1'b1);
  endfunction

  // PORT REGISTERS
  logic              port_valid_r;
  logic [MII_DW-1:0] port_data_r;
  logic [MII_CW-1:0] port_ctrl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
    end else begin
      port_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    port_data_r <= i_mii_data;
    port_ctrl_r <= i_mii_ctrl;
  end

  // COLUMN CLASSES
  logic              cls_valid_r;
  logic [MII_DW-1:0] cls_data_r;
  logic              cls_start_r   [COL_N];
  logic [ POS_W-1:0] cls_first_r   [COL_N];
  logic              cls_pre_ctrl_r[COL_N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cls_valid_r <= 1'b0;
    end else begin
      cls_valid_r <= port_valid_r;
    end
  end

  logic [POS_W-1:0] first_ctrl[COL_N];

  always_comb begin
    for (int col = 0; col < COL_N; col++) begin
      first_ctrl[col] = POS_NONE;
      for (int index = COL_BYTES - 1; index >= 0; index--) begin
        if (port_ctrl_r[COL_BYTES*col+index]) begin
          first_ctrl[col] = POS_W'(index);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cls_data_r  <= port_data_r;
    cls_first_r <= first_ctrl;
    for (int col = 0; col < COL_N; col++) begin
      cls_start_r[col] <= port_ctrl_r[COL_BYTES*col] &&
          (port_data_r[8*COL_BYTES*col+:8] == CC_START);
      cls_pre_ctrl_r[col] <= |port_ctrl_r[COL_BYTES*col+1+:COL_BYTES-1];
    end
  end

  // DELINEATION
  // The same rules as the decoder, per column: the open frame ends at the
  // first control character or at 16,383 bytes, and a start in byte 0 opens a
  // frame whose preamble column may end it at once.
  logic              open_r;
  logic [FCOL_W-1:0] fcol_r;
  logic              walk_open;
  logic [FCOL_W-1:0] walk_fcol;
  logic [ FID_W-1:0] walk_fid;
  logic [ POS_W-1:0] dl_nbytes [COL_N];
  logic              dl_end    [COL_N];
  logic              dl_start  [COL_N];
  logic              dl_cut    [COL_N];  // new frame ended in its preamble
  logic [ FID_W-1:0] dl_fid    [COL_N];
  logic [FCOL_W-1:0] dl_fcol   [COL_N];

  always_comb begin
    walk_open = open_r;
    walk_fcol = fcol_r;
    walk_fid  = '0;
    for (int col = 0; col < COL_N; col++) begin
      dl_nbytes[col] = '0;
      dl_end[col]    = 1'b0;
      dl_start[col]  = 1'b0;
      dl_cut[col]    = 1'b0;
      dl_fid[col]    = walk_fid;
      dl_fcol[col]   = walk_fcol;

      if (walk_open) begin
        if ((walk_fcol == FCOL_LAST) && (cls_first_r[col] >= LIMIT_POS)) begin
          dl_nbytes[col] = LIMIT_POS;
          dl_end[col] = 1'b1;
          walk_open = 1'b0;
        end else if (cls_first_r[col] != POS_NONE) begin
          dl_nbytes[col] = cls_first_r[col];
          dl_end[col] = 1'b1;
          walk_open = 1'b0;
        end else begin
          dl_nbytes[col] = POS_NONE;
          walk_fcol = walk_fcol + 1'b1;
        end
      end

      if (!walk_open && cls_start_r[col]) begin
        dl_start[col] = 1'b1;
        walk_fid = FID_W'(col + 1);
        walk_fcol = '0;
        if (cls_pre_ctrl_r[col]) begin
          dl_cut[col] = 1'b1;
        end else begin
          walk_open = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      fcol_r <= '0;
    end else if (cls_valid_r) begin
      open_r <= walk_open;
      fcol_r <= walk_fcol;
    end
  end

  logic              dl_valid_r;
  logic [MII_DW-1:0] dl_data_r;
  logic [ POS_W-1:0] dl_nbytes_r                                   [COL_N];
  logic              dl_end_r                                      [COL_N];
  logic              dl_start_r                                    [COL_N];
  logic              dl_cut_r                                      [COL_N];
  logic [ FID_W-1:0] dl_fid_r                                      [COL_N];
  logic [FCOL_W-1:0] dl_fcol_r                                     [COL_N];
  logic              dl_open_r;  // a frame runs into the next word
  logic [ FID_W-1:0] dl_open_fid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_valid_r <= 1'b0;
    end else begin
      dl_valid_r <= cls_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    dl_data_r     <= cls_data_r;
    dl_nbytes_r   <= dl_nbytes;
    dl_end_r      <= dl_end;
    dl_start_r    <= dl_start;
    dl_cut_r      <= dl_cut;
    dl_fid_r      <= dl_fid;
    dl_fcol_r     <= dl_fcol;
    dl_open_r     <= walk_open;
    dl_open_fid_r <= walk_fid;
  end

  // FIRST END AND SKIPPED FRAMES
  // Only the first frame end of a word reaches the capture as a record. A frame
  // that starts and ends in a word after an earlier end takes no ring space.
  logic             first_valid;
  logic [FID_W-1:0] first_fid;
  logic [      2:0] end_count;
  logic             ends_in_word[COL_N];
  logic             eligible    [COL_N];

  always_comb begin
    first_valid = 1'b0;
    first_fid   = '0;
    end_count   = '0;
    for (int col = COL_N - 1; col >= 0; col--) begin
      if (dl_cut_r[col]) begin
        first_valid = 1'b1;
        first_fid   = FID_W'(col + 1);
      end
      if (dl_end_r[col]) begin
        first_valid = 1'b1;
        first_fid   = dl_fid_r[col];
      end
    end
    for (int col = 0; col < COL_N; col++) begin
      end_count = end_count + 3'(dl_end_r[col]) + 3'(dl_cut_r[col]);
      ends_in_word[col] = dl_cut_r[col];
      for (int later = col + 1; later < COL_N; later++) begin
        if (dl_end_r[later] && (dl_fid_r[later] == FID_W'(col + 1))) begin
          ends_in_word[col] = 1'b1;
        end
      end
      eligible[col] = dl_start_r[col] && (!ends_in_word[col] || (first_fid == FID_W'(col + 1)));
    end
  end

  // RING SPACE
  // The frame open at the word start keeps what it was given when it started.
  logic                  cur_credit_r;
  logic                  cur_busy_r;
  logic [     TAG_W-1:0] cur_tag_r;
  logic [RING_COL_W-1:0] cur_pos_r;
  logic [RING_COL_W-1:0] wcol_r;

  logic [RING_COL_W-1:0] wcol;
  logic [           1:0] used;
  logic                  new_credit   [COL_N];
  logic                  new_busy     [COL_N];
  logic [RING_COL_W-1:0] new_pos      [COL_N];
  logic                  col_we       [COL_N];
  logic [RING_COL_W-1:0] col_addr     [COL_N];
  logic [     POS_W-1:0] col_keep     [COL_N];
  logic                  frame_write;
  logic [    FCOL_W-1:0] slice_col;
  logic [           2:0] slice_rem;

  assign slice_col = i_cfg.slice[LEN_W-1:3];
  assign slice_rem = i_cfg.slice[2:0];

  always_comb begin
    wcol = i_restart ? '0 : wcol_r;
    used = '0;
    for (int col = 0; col < COL_N; col++) begin
      new_credit[col] = 1'b0;
      new_busy[col]   = 1'b0;
      new_pos[col]    = '0;
    end

    for (int col = 0; col < COL_N; col++) begin
      // frame bytes, cut at the slice
      if (dl_fcol_r[col] < slice_col) begin
        col_keep[col] = dl_nbytes_r[col];
      end else if ((dl_fcol_r[col] == slice_col) && (dl_nbytes_r[col] > POS_W'(slice_rem))) begin
        col_keep[col] = POS_W'(slice_rem);
      end else if (dl_fcol_r[col] == slice_col) begin
        col_keep[col] = dl_nbytes_r[col];
      end else begin
        col_keep[col] = '0;
      end

      if (dl_fid_r[col] == '0) begin
        frame_write = cur_credit_r && (cur_tag_r == i_tag);
      end else begin
        frame_write = new_credit[slot_of(dl_fid_r[col])];
      end
      col_we[col]   = dl_valid_r && i_run && frame_write && (col_keep[col] != '0);
      col_addr[col] = wcol;
      if (col_we[col]) begin
        wcol = wcol + 1'b1;
      end

      // a frame starting here
      if (dl_valid_r && eligible[col] && i_run) begin
        if (CREDIT_W'(used) < i_credits) begin
          new_credit[col] = 1'b1;
          new_pos[col] = wcol;
          wcol = wcol + RING_COL_W'(HDR_COLS);
          used = used + 1'b1;
        end else begin
          new_busy[col] = 1'b1;
        end
      end
    end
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
      if (dl_valid_r && dl_open_r && (dl_open_fid_r != '0)) begin
        cur_credit_r <= new_credit[slot_of(dl_open_fid_r)];
        cur_busy_r   <= new_busy[slot_of(dl_open_fid_r)];
        cur_tag_r    <= i_tag;
        cur_pos_r    <= new_pos[slot_of(dl_open_fid_r)];
      end
    end
  end

  assign o_alloc = used;
  assign o_skip_word = (dl_valid_r && i_run) ? (end_count - 3'(first_valid)) : '0;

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
    if (first_fid == '0) begin
      first_entry.credit = cur_credit_r;
      first_entry.busy   = cur_busy_r;
      first_entry.tag    = cur_tag_r;
      first_entry.pos    = cur_pos_r;
    end else begin
      first_entry.credit = new_credit[slot_of(first_fid)];
      first_entry.busy   = new_busy[slot_of(first_fid)];
      first_entry.tag    = i_tag;
      first_entry.pos    = new_pos[slot_of(first_fid)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r       <= 1'b0;
      wr_we_r          <= '{default: 1'b0};
      wr_entry_valid_r <= 1'b0;
    end else begin
      wr_valid_r       <= dl_valid_r;
      wr_we_r          <= col_we;
      wr_entry_valid_r <= dl_valid_r && first_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r       <= col_addr;
    wr_keep_r       <= col_keep;
    wr_nbytes_r     <= dl_nbytes_r;
    wr_fcol_r       <= dl_fcol_r;
    wr_data_r       <= dl_data_r;
    wr_entry_r      <= first_entry;
    wr_first_old_r  <= (first_fid == '0);
    wr_open_valid_r <= dl_open_r;
    wr_open_old_r   <= (dl_open_fid_r == '0);
    for (int col = 0; col < COL_N; col++) begin
      wr_first_r[col] <= first_valid && (dl_fid_r[col] == first_fid);
      wr_open_r[col]  <= dl_open_r && (dl_fid_r[col] == dl_open_fid_r);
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
  for (genvar col = 0; col < COL_N; col++) begin : g_col_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dl_valid_r && dl_end_r[col] |-> dl_nbytes_r[col] <= POS_NONE)
    else $error("vt_cap_front: frame end past the column");
    for (genvar other = col + 1; other < COL_N; other++) begin : g_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_col_we[col] && o_col_we[other] |-> o_col_addr[col] != o_col_addr[other])
      else $error("vt_cap_front: two columns on one ring address");
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dl_valid_r |-> end_count <= 3'(STAT_LANES))
  else $error("vt_cap_front: more frame ends in a word than the decoder reports");
`endif

endmodule
