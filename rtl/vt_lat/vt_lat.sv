// Latency and delay variation per stream.
module vt_lat
  import vt_pkg::*;
  import vt_an_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_rec_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  rx_rec_t   i_rec,          // lengths, flags and the sequence belong to other units
    // verilator lint_on UNUSEDSIGNAL
    input  an_edges_t i_edges,
    input  logic      i_state_clear,
    input  logic      i_cnt_clear,
    input  logic      i_snapshot,
    input  win_req_t  i_win_req,
    output win_rsp_t  o_win_rsp,
    output logic      o_range_err     // tracked record of 3 cycles ago, latency invalid
);

  // CONSTANTS
  localparam int STREAM_W = AN_STREAM_W;
  localparam int LAT_W = AN_LAT_W;
  localparam int RANGE_W = 16;
  localparam int COUNT_HALF_W = 24;
  localparam int SUM_W = 64;
  localparam int SUM_LOW_W = 22;
  localparam int SUM_MID_W = 21;
  localparam int SUM_TOP_W = SUM_W - SUM_LOW_W - SUM_MID_W;
  localparam int PDV_HALF_W = LAT_W / 2;
  localparam int EPOCH_W = AN_EPOCH_W;
  localparam int WORD_W = AN_WORD_W;
  localparam int PRE_N = 3;  // latency stages ahead of the state pipeline

  // Stages of the read-modify-write pipeline. Each field group is updated in
  // its own stage, so that every loop from one record of a stream to the
  // next closes in one cycle. The 64-bit sums are split in three pieces,
  // because a 32-bit add behind the forwarding select does not leave the
  // placement allowance of the clock.
  localparam int WB = AN_WB;
  localparam int ST_FIRST = 2;  // last, range errors, min, max, low pieces
  localparam int ST_SECOND = 3;  // counter high half, middle sum piece, delay variation
  localparam int ST_PDV = 4;  // top sum piece, delay variation min and max, bins low
  localparam int ST_PDV_MID = 5;  // bins high
  localparam int ST_PDV_TOP = 6;
  localparam int GROUPS = ST_PDV_TOP - ST_FIRST + 1;

  localparam int BINS = AN_BINS;
  localparam int BIN_HALF_W = AN_BIN_W / 2;
  localparam int BIN_INDEX_W = AN_BIN_INDEX_W;


  // TYPES
  typedef logic [BINS-1:0][BIN_HALF_W-1:0] bin_half_t;

  typedef struct packed {
    bin_half_t               hist_high;
    bin_half_t               hist_low;
    logic                    has_last;
    logic [LAT_W-1:0]        last;
    logic [RANGE_W-1:0]      range_err;
    logic [LAT_W-1:0]        lat_min;
    logic [LAT_W-1:0]        lat_max;
    logic [COUNT_HALF_W-1:0] count_high;
    logic [COUNT_HALF_W-1:0] count_low;
    logic [SUM_TOP_W-1:0]    sum_top;
    logic [SUM_MID_W-1:0]    sum_mid;
    logic [SUM_LOW_W-1:0]    sum_low;
    logic [LAT_W-1:0]        pdv_min;
    logic [LAT_W-1:0]        pdv_max;
    logic [SUM_TOP_W-1:0]    pdv_sum_top;
    logic [SUM_MID_W-1:0]    pdv_sum_mid;
    logic [SUM_LOW_W-1:0]    pdv_sum_low;
  } lat_state_t;

  typedef struct packed {
    logic                   track;
    logic                   read;
    logic                   hist;
    logic [STREAM_W-1:0]    index;
    logic [WORD_W-1:0]      word;
    logic                   lat_ok;
    logic [LAT_W-1:0]       lat;
    logic [AN_EDGES-1:0]    edge_below;     // edges at or below the latency
    logic [BIN_INDEX_W-1:0] bin;
    logic                   carry_bin;
    logic [EPOCH_W-1:0]     state_epoch;
    logic [EPOCH_W-1:0]     count_epoch;
    logic                   state_valid;
    logic                   count_valid;
    logic [WB:1]            fwd;            // distance to the youngest older update of the stream
    logic                   fwd_count;      // that update is in the same counter epoch
    logic                   next_keep;      // the update just ahead is of the stream and epoch
    logic                   next_clear;     // the same, with a counter clear in between
    logic                   captured;
    an_snap_t               snap;
    logic                   use_pdv;
    logic [LAT_W-1:0]       last_old;
    logic                   rise_borrow;    // low half of the latency minus the last one
    logic [PDV_HALF_W-1:0]  rise_low;
    logic                   fall_borrow;    // low half of the last one minus the latency
    logic [PDV_HALF_W-1:0]  fall_low;
    logic [LAT_W-1:0]       pdv;
    logic                   carry_count;
    logic                   carry_sum;
    logic                   carry_sum_mid;
    logic                   carry_pdv;
    logic                   carry_pdv_mid;
  } lat_op_t;

  localparam int STATE_W = $bits(lat_state_t);

  // Counter clears keep the last latency and restart everything else.
  function automatic lat_state_t count_mask(input lat_state_t state, input logic keep);
    lat_state_t result;
    result = '0;
    result.lat_min = '1;
    result.pdv_min = '1;
    result.has_last = state.has_last;
    result.last = state.last;
    if (keep) begin
      result = state;
    end
    return result;
  endfunction

  // Fields updated in stage ST_FIRST + group
  function automatic lat_state_t group_mask(input int group);
    lat_state_t mask;
    mask = '0;
    case (group)
      0: begin
        mask.has_last = 1'b1;
        mask.last = '1;
        mask.range_err = '1;
        mask.lat_min = '1;
        mask.lat_max = '1;
        mask.count_low = '1;
        mask.sum_low = '1;
      end
      1: begin
        mask.count_high = '1;
        mask.sum_mid = '1;
      end
      2: begin
        mask.sum_top = '1;
        mask.pdv_min = '1;
        mask.pdv_max = '1;
        mask.pdv_sum_low = '1;
        mask.hist_low = '1;
      end
      3: begin
        mask.pdv_sum_mid = '1;
        mask.hist_high   = '1;
      end
      default: begin
        mask.pdv_sum_top = '1;
      end
    endcase
    return mask;
  endfunction

  function automatic lat_state_t merge(input lat_state_t base, input lat_state_t source,
                                       input lat_state_t mask);
    return (base & ~mask) | (source & mask);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The upper word bit selects the unit and is checked before the read.
  // The has_last flag has no word of its own.
  function automatic logic [31:0] word_select(input lat_state_t state,
                                              input logic [WORD_W-1:0] word);
    // verilator lint_on UNUSEDSIGNAL
    logic [31:0] value;
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] pdv_sum;
    sum = {state.sum_top, state.sum_mid, state.sum_low};
    pdv_sum = {state.pdv_sum_top, state.pdv_sum_mid, state.pdv_sum_low};
    case (word[3:0])
      4'd0: value = {state.count_high[7:0], state.count_low};
      4'd1: value = {state.range_err, state.count_high[COUNT_HALF_W-1:8]};
      4'd2: value = state.lat_min[31:0];
      4'd3: value = 32'(state.lat_min[LAT_W-1:32]);
      4'd4: value = state.lat_max[31:0];
      4'd5: value = 32'(state.lat_max[LAT_W-1:32]);
      4'd6: value = sum[31:0];
      4'd7: value = sum[SUM_W-1:32];
      4'd8: value = state.last[31:0];
      4'd9: value = 32'(state.last[LAT_W-1:32]);
      4'd10: value = state.pdv_min[31:0];
      4'd11: value = 32'(state.pdv_min[LAT_W-1:32]);
      4'd12: value = state.pdv_max[31:0];
      4'd13: value = 32'(state.pdv_max[LAT_W-1:32]);
      4'd14: value = pdv_sum[31:0];
      default: value = pdv_sum[SUM_W-1:32];
    endcase
    return value;
  endfunction

  // Bin b reads as bits 31:0 at word 2b and bits 39:32 at word 2b+1.
  function automatic logic [31:0] bin_select(input bin_half_t high, input bin_half_t low,
                                             input logic [WORD_W-1:0] word);
    logic [BIN_INDEX_W-1:0] bin;
    logic [AN_BIN_W-1:0] value;
    bin   = word[WORD_W-1:1];
    value = {high[bin], low[bin]};
    return word[0] ? 32'(value[AN_BIN_W-1:32]) : value[31:0];
  endfunction

  function automatic logic [BIN_INDEX_W-1:0] count_edges(input logic [AN_EDGES-1:0] below);
    logic [BIN_INDEX_W-1:0] count;
    count = '0;
    for (int i = 0; i < AN_EDGES; i++) begin
      count = count + BIN_INDEX_W'(below[i]);
    end
    return count;
  endfunction

  // STATE
  logic [RX_STREAMS-1:0] state_valid;
  logic [RX_STREAMS-1:0] count_valid;
  logic [EPOCH_W-1:0] state_epoch;
  logic [EPOCH_W-1:0] count_epoch;
  logic [PRE_N-1:0] state_clear_r;
  logic [PRE_N-1:0] count_clear_r;
  logic [PRE_N-1:0] snapshot_r;
  an_edges_t edges_r[1:PRE_N];  // edges of the records in each stage ahead of stage 0

  lat_op_t entry_r;
  lat_op_t entry_nxt;
  lat_op_t op_r[1:WB];
  lat_op_t op_nxt[0:WB-1];
  lat_state_t work_r[1:WB];
  lat_state_t work_nxt[0:WB-1];
  an_tag_t [WB:1] stage_tag;

  logic clear_state;
  logic clear_count;
  logic snapshot;
  logic [STATE_W-1:0] ram_rdata;
  logic ram_we;
  logic [STATE_W-1:0] snap_rdata;
  logic snap_hold;
  logic read_copied;
  logic read_state_valid;
  logic read_count_valid;

  always_comb begin
    for (int k = 1; k <= WB; k++) begin
      stage_tag[k] = '{op_r[k].track, op_r[k].index, op_r[k].state_epoch, op_r[k].count_epoch};
    end
  end

  // Clears and records meet the state pipeline PRE_N cycles after
  // acceptance, so the clears, the snapshot and the histogram edges are
  // delayed to keep their order with records.
  assign clear_state = state_clear_r[PRE_N-1];
  assign clear_count = count_clear_r[PRE_N-1];
  assign snapshot = snapshot_r[PRE_N-1];

  // HOST WINDOW
  logic read_in;
  logic read_hist;
  logic [STREAM_W-1:0] read_stream;
  // verilator lint_off UNUSEDSIGNAL
  logic [STREAM_W-1:0] ram_stream;  // the RAMs are read from the pipeline here
  // verilator lint_on UNUSEDSIGNAL
  logic [WORD_W-1:0] read_word;
  logic [31:0] answer;

  assign answer = op_r[WB].hist ? bin_select(
      work_r[WB].hist_high, work_r[WB].hist_low, op_r[WB].word
  ) : word_select(
      work_r[WB], op_r[WB].word
  );

  vt_an_window #(
      .UNIT_SELECT(1'b1),
      .HIST_WINDOW(1'b1)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_win_req     (i_win_req),
      .i_rec_valid   (i_rec_valid),
      .i_hold        (snap_hold),
      .i_answer_valid(op_r[WB].read),
      .i_answer_data (answer),
      .o_read        (read_in),
      .o_read_stream (read_stream),
      .o_ram_stream  (ram_stream),
      .o_read_word   (read_word),
      .o_read_hist   (read_hist),
      .o_win_rsp     (o_win_rsp)
  );

  // LATENCY
  logic diff_track;
  logic diff_read;
  logic diff_hist;
  logic [STREAM_W-1:0] diff_index;
  logic [WORD_W-1:0] diff_word;
  logic diff_lat_ok;
  logic [LAT_W-1:0] diff_lat;

  vt_lat_diff u_diff (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (i_rec_valid),
      .i_rec        (i_rec),
      .i_read       (read_in),
      .i_read_stream(read_stream),
      .i_read_word  (read_word),
      .i_read_hist  (read_hist),
      .o_track      (diff_track),
      .o_read       (diff_read),
      .o_hist       (diff_hist),
      .o_index      (diff_index),
      .o_word       (diff_word),
      .o_lat_ok     (diff_lat_ok),
      .o_lat        (diff_lat)
  );

  always_comb begin
    entry_nxt = '0;
    entry_nxt.track = diff_track;
    entry_nxt.read = diff_read;
    entry_nxt.hist = diff_hist;
    entry_nxt.index = diff_index;
    entry_nxt.word = diff_word;
    entry_nxt.lat_ok = diff_lat_ok;
    entry_nxt.lat = diff_lat;
  end

  // STAGE 0: MATCH AND RAM READ
  // A record in the cycle of a snapshot written with a clear is taken after
  // the clear too, so that the snapshot and the clear cut at one point and
  // the record is counted once.
  logic [WB:1] fwd;
  logic fwd_count;
  logic cut_state;
  logic cut_count;
  logic [EPOCH_W-1:0] entry_state_epoch;
  logic [EPOCH_W-1:0] entry_count_epoch;

  assign cut_state = snapshot && clear_state;
  assign cut_count = snapshot && clear_count;
  assign entry_state_epoch = state_epoch + EPOCH_W'(cut_state);
  assign entry_count_epoch = count_epoch + EPOCH_W'(cut_count);

  // Reads take the snapshot, never an update in flight.
  vt_an_forward #(
      .WB(WB)
  ) u_forward (
      .i_enable     (entry_r.track),
      .i_stream     (entry_r.index),
      .i_state_epoch(entry_state_epoch),
      .i_count_epoch(entry_count_epoch),
      .i_stage      (stage_tag),
      .o_fwd        (fwd),
      .o_fwd_count  (fwd_count)
  );

  always_comb begin
    lat_op_t op;

    op = entry_r;
    op.state_epoch = entry_state_epoch;
    op.count_epoch = entry_count_epoch;
    op.state_valid = state_valid[op.index] && !cut_state;
    op.count_valid = (count_valid[op.index] || cut_state) && !cut_count;
    op.fwd = fwd;
    op.fwd_count = fwd_count;
    op.captured = fwd[WB];
    for (int i = 0; i < AN_EDGES; i++) begin
      op.edge_below[i] = (edges_r[PRE_N][i] <= op.lat[LAT_W-1:RX_FRAC_W]);
    end
    op_nxt[0]   = op;

    // The update leaving WB this cycle is not in the RAM read data.
    work_nxt[0] = count_mask(work_r[WB], op.fwd_count);
  end

  // STAGE 1: BASE STATE
  // A host read takes the stream's saved row once it is copied, and the live
  // row before that, with the valid flags of the snapshot. An older update
  // of the stream in flight gives every field group that it has finished.
  always_comb begin
    lat_op_t op;
    lat_state_t work;
    lat_state_t row;
    logic state_valid_base;
    logic count_valid_base;

    op = op_r[1];
    row = lat_state_t'((op.read && read_copied) ? snap_rdata : ram_rdata);
    state_valid_base = op.read ? read_state_valid : op.state_valid;
    count_valid_base = op.read ? read_count_valid : op.count_valid;

    if (op.captured) begin
      work = work_r[1];
    end else if (!state_valid_base) begin
      work = count_mask('0, 1'b0);
    end else begin
      work = count_mask(row, count_valid_base);
    end

    for (int group = 0; group < GROUPS; group++) begin
      for (int older = ST_FIRST + group + 1; older <= WB; older++) begin
        if (op.fwd[older-1]) begin
          work = merge(work, count_mask(work_r[older], op.fwd_count), group_mask(group));
        end
      end
    end

    op.bin = count_edges(op.edge_below);
    op_nxt[1] = op;
    work_nxt[1] = work;
  end

  // FORWARDING IN LATER STAGES
  // From stage 2 on, a group can only still be missing from the update just
  // ahead of its own stage, so each group has a single source per stage. The
  // select of the group that is updated in the stage is decoded a cycle
  // early, because it drives several hundred loads ahead of the carry chains.
  lat_state_t base[ST_FIRST:WB-1];

  for (genvar stage = ST_FIRST; stage < WB; stage++) begin : g_forward
    always_comb begin
      lat_state_t work;

      work = work_r[stage];
      if (op_r[stage].next_keep) begin
        work = merge(work, work_r[stage+1], group_mask(stage - ST_FIRST));
      end
      if (op_r[stage].next_clear) begin
        work = merge(work, count_mask(work_r[stage+1], 1'b0), group_mask(stage - ST_FIRST));
      end
      for (int group = stage - ST_FIRST + 1; group < GROUPS; group++) begin
        if (op_r[stage].fwd[ST_FIRST+group+1-stage]) begin
          work = merge(work, count_mask(work_r[ST_FIRST+group+1], op_r[stage].fwd_count),
                       group_mask(group));
        end
      end
      base[stage] = work;
    end
  end

  // STAGE 2: LAST, RANGE ERRORS, MIN, MAX, LOW PIECES
  always_comb begin
    lat_op_t op;
    lat_state_t work;
    logic sample;
    logic below_own;
    logic above_own;
    logic below_next;
    logic above_next;
    logic [PDV_HALF_W:0] rise_own;
    logic [PDV_HALF_W:0] rise_next;
    logic [PDV_HALF_W:0] fall_own;
    logic [PDV_HALF_W:0] fall_next;
    logic [SUM_LOW_W-1:0] sum_add;

    op = op_r[ST_FIRST];
    work = base[ST_FIRST];

    sample = op.track && op.lat_ok;
    op.last_old = work.last;
    op.use_pdv = sample && work.has_last;

    // The last latency survives counter clears, so it has no initial value.
    rise_own = {1'b0, op.lat[PDV_HALF_W-1:0]} - {1'b0, work_r[ST_FIRST].last[PDV_HALF_W-1:0]};
    rise_next = {1'b0, op.lat[PDV_HALF_W-1:0]} - {1'b0, work_r[ST_FIRST+1].last[PDV_HALF_W-1:0]};
    fall_own = {1'b0, work_r[ST_FIRST].last[PDV_HALF_W-1:0]} - {1'b0, op.lat[PDV_HALF_W-1:0]};
    fall_next = {1'b0, work_r[ST_FIRST+1].last[PDV_HALF_W-1:0]} - {1'b0, op.lat[PDV_HALF_W-1:0]};
    {op.rise_borrow, op.rise_low} = op.fwd[1] ? rise_next : rise_own;
    {op.fall_borrow, op.fall_low} = op.fwd[1] ? fall_next : fall_own;

    // Both candidates are compared, so that the forwarding select only
    // picks a result and stays off the comparators.
    below_own = op.lat < work_r[ST_FIRST].lat_min;
    above_own = op.lat > work_r[ST_FIRST].lat_max;
    below_next = op.fwd_count ? (op.lat < work_r[ST_FIRST+1].lat_min) : (op.lat != '1);
    above_next = op.fwd_count ? (op.lat > work_r[ST_FIRST+1].lat_max) : (op.lat != '0);
    if (sample && (op.fwd[1] ? below_next : below_own)) begin
      work.lat_min = op.lat;
    end
    if (sample && (op.fwd[1] ? above_next : above_own)) begin
      work.lat_max = op.lat;
    end
    if (sample) begin
      work.has_last = 1'b1;
      work.last = op.lat;
    end
    {op.carry_count, work.count_low} = {1'b0, work.count_low} + (COUNT_HALF_W + 1)'(sample);
    sum_add = sample ? op.lat[SUM_LOW_W-1:0] : '0;
    {op.carry_sum, work.sum_low} = {1'b0, work.sum_low} + {1'b0, sum_add};
    if (op.track && !op.lat_ok && (work.range_err != '1)) begin
      work.range_err = work.range_err + 1'b1;
    end

    op_nxt[ST_FIRST]   = op;
    work_nxt[ST_FIRST] = work;
  end

  // STAGE 3: COUNTER HIGH HALF, MIDDLE SUM PIECE, DELAY VARIATION
  always_comb begin
    lat_op_t op;
    lat_state_t work;
    logic [SUM_MID_W-1:0] sum_add;
    logic [PDV_HALF_W:0] rise_high;
    // verilator lint_off UNUSEDSIGNAL
    logic [PDV_HALF_W:0] fall_high;  // used only when it is not negative
    // verilator lint_on UNUSEDSIGNAL

    op = op_r[ST_SECOND];
    work = base[ST_SECOND];

    sum_add = (op.track && op.lat_ok) ? SUM_MID_W'(op.lat[LAT_W-1:SUM_LOW_W]) : '0;
    work.count_high = work.count_high + COUNT_HALF_W'(op.carry_count);
    {op.carry_sum_mid, work.sum_mid} = {1'b0, work.sum_mid} + {1'b0, sum_add} +
        (SUM_MID_W + 1)'(op.carry_sum);

    // Delay variation, high halves of both differences
    rise_high = {1'b0, op.lat[LAT_W-1:PDV_HALF_W]} - {1'b0, op.last_old[LAT_W-1:PDV_HALF_W]} -
        (PDV_HALF_W + 1)'(op.rise_borrow);
    fall_high = {1'b0, op.last_old[LAT_W-1:PDV_HALF_W]} - {1'b0, op.lat[LAT_W-1:PDV_HALF_W]} -
        (PDV_HALF_W + 1)'(op.fall_borrow);
    op.pdv = rise_high[PDV_HALF_W] ? {fall_high[PDV_HALF_W-1:0], op.fall_low} :
        {rise_high[PDV_HALF_W-1:0], op.rise_low};

    op_nxt[ST_SECOND] = op;
    work_nxt[ST_SECOND] = work;
  end

  // STAGE 4: TOP SUM PIECE, DELAY VARIATION MIN AND MAX, LOW HALVES OF THE BINS
  always_comb begin
    lat_op_t op;
    lat_state_t work;
    logic below_own;
    logic above_own;
    logic below_next;
    logic above_next;
    logic [SUM_LOW_W-1:0] sum_add;

    op = op_r[ST_PDV];
    work = base[ST_PDV];

    work.sum_top = work.sum_top + SUM_TOP_W'(op.carry_sum_mid);

    // One incrementer per bin
    op.carry_bin = 1'b0;
    for (int b = 0; b < BINS; b++) begin
      logic hit;
      logic carry;
      hit = op.track && op.lat_ok && (op.bin == BIN_INDEX_W'(b));
      {carry, work.hist_low[b]} = {1'b0, work.hist_low[b]} + (BIN_HALF_W + 1)'(hit);
      op.carry_bin = op.carry_bin | carry;
    end

    below_own  = op.pdv < work_r[ST_PDV].pdv_min;
    above_own  = op.pdv > work_r[ST_PDV].pdv_max;
    below_next = op.fwd_count ? (op.pdv < work_r[ST_PDV+1].pdv_min) : (op.pdv != '1);
    above_next = op.fwd_count ? (op.pdv > work_r[ST_PDV+1].pdv_max) : (op.pdv != '0);

    if (op.use_pdv) begin
      if (op.fwd[1] ? below_next : below_own) begin
        work.pdv_min = op.pdv;
      end
      if (op.fwd[1] ? above_next : above_own) begin
        work.pdv_max = op.pdv;
      end
    end
    sum_add = op.use_pdv ? op.pdv[SUM_LOW_W-1:0] : '0;
    {op.carry_pdv, work.pdv_sum_low} = {1'b0, work.pdv_sum_low} + {1'b0, sum_add};

    op_nxt[ST_PDV] = op;
    work_nxt[ST_PDV] = work;
  end

  // STAGE 5: HIGH HALVES OF THE BINS, MIDDLE DELAY VARIATION SUM PIECE
  always_comb begin
    lat_op_t op;
    lat_state_t work;
    logic [SUM_MID_W-1:0] sum_add;

    op   = op_r[ST_PDV_MID];
    work = base[ST_PDV_MID];

    for (int b = 0; b < BINS; b++) begin
      if (op.carry_bin && (op.bin == BIN_INDEX_W'(b))) begin
        work.hist_high[b] = work.hist_high[b] + 1'b1;
      end
    end

    sum_add = op.use_pdv ? SUM_MID_W'(op.pdv[LAT_W-1:SUM_LOW_W]) : '0;
    {op.carry_pdv_mid, work.pdv_sum_mid} = {1'b0, work.pdv_sum_mid} + {1'b0, sum_add} +
        (SUM_MID_W + 1)'(op.carry_pdv);

    op_nxt[ST_PDV_MID] = op;
    work_nxt[ST_PDV_MID] = work;
  end

  // STAGE 6: TOP DELAY VARIATION SUM PIECE
  always_comb begin
    lat_op_t op;
    lat_state_t work;

    op = op_r[ST_PDV_TOP];
    work = base[ST_PDV_TOP];
    work.pdv_sum_top = work.pdv_sum_top + SUM_TOP_W'(op.carry_pdv_mid);

    op_nxt[ST_PDV_TOP] = op;
    work_nxt[ST_PDV_TOP] = work;
  end

  // STAGE 7: WRITE BACK
  vt_an_state #(
      .WIDTH(STATE_W)
  ) u_state (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state_clear     (clear_state),
      .i_count_clear     (clear_count),
      .o_state_epoch     (state_epoch),
      .o_count_epoch     (count_epoch),
      .o_state_valid     (state_valid),
      .o_count_valid     (count_valid),
      .i_read_next       (entry_nxt.track || entry_nxt.read),
      .i_read_stream_next(entry_nxt.index),
      .o_read_data       (ram_rdata),
      .i_next_tag        (stage_tag[WB-1]),
      .i_write_tag       (stage_tag[WB]),
      .i_write_data      (work_r[WB]),
      .o_write           (ram_we)
  );

  // SNAPSHOT
  vt_an_snap #(
      .WIDTH(STATE_W),
      .WB   (WB)
  ) u_snap (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_request         (i_snapshot),
      .i_snapshot        (snapshot),
      .i_state_epoch     (state_epoch),
      .i_count_epoch     (count_epoch),
      .i_state_valid     (state_valid),
      .i_count_valid     (count_valid),
      .i_ram_rdata       (ram_rdata),
      .i_write_tag       (stage_tag[WB]),
      .i_next_stream     (stage_tag[WB-1].stream),
      .i_write_snap      (op_r[WB].snap),
      .i_write_data      (work_r[WB]),
      .i_read            (entry_r.read),
      .i_read_stream     (entry_r.index),
      .i_read_next       (entry_nxt.read),
      .i_ram_stream_next (entry_nxt.index),
      .o_hold            (snap_hold),
      .o_read_copied     (read_copied),
      .o_read_state_valid(read_state_valid),
      .o_read_count_valid(read_count_valid),
      .o_read_data       (snap_rdata)
  );

  // REGISTERS
  // Ops past stage 0 in the cycle of a snapshot were accepted before it.
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
    edges_r[1] <= i_edges;
    for (int j = 2; j <= PRE_N; j++) begin
      edges_r[j] <= edges_r[j-1];
    end
    for (int j = 1; j <= WB; j++) begin
      op_r[j]   <= op_nxt[j-1];
      work_r[j] <= work_nxt[j-1];
    end
    for (int j = 2; j <= WB; j++) begin
      op_r[j].next_keep  <= op_nxt[j-1].fwd[1] && op_nxt[j-1].fwd_count;
      op_r[j].next_clear <= op_nxt[j-1].fwd[1] && !op_nxt[j-1].fwd_count;
    end
    for (int j = 2; j <= WB; j++) begin
      op_r[j].snap <= snap_mark(
          op_nxt[j-1].snap,
          snapshot,
          op_nxt[j-1].state_epoch,
          op_nxt[j-1].count_epoch,
          state_epoch,
          count_epoch
      );
    end

    if (!i_rst_n) begin
      state_clear_r <= '0;
      count_clear_r <= '0;
      snapshot_r <= '0;
      entry_r.track <= 1'b0;
      entry_r.read <= 1'b0;
      for (int j = 1; j <= WB; j++) begin
        op_r[j].track <= 1'b0;
        op_r[j].read  <= 1'b0;
      end
    end else begin
      state_clear_r <= {state_clear_r[PRE_N-2:0], i_state_clear};
      count_clear_r <= {count_clear_r[PRE_N-2:0], i_cnt_clear};
      snapshot_r <= {snapshot_r[PRE_N-2:0], i_snapshot};
    end
  end

  // LATENCY VERDICT
  assign o_range_err = entry_r.track && !entry_r.lat_ok;

  // ASSERTIONS
`ifndef SYNTHESIS
  generate
    for (genvar j = 1; j <= WB; j++) begin : g_stage_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (op_r[j].track || op_r[j].read) |-> $onehot0(
          op_r[j].fwd
      ))
      else $error("vt_lat: forward select of stage %0d not one-hot", j);
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(op_r[j].track && op_r[j].read))
      else $error("vt_lat: record and read share stage %0d", j);
    end
  endgenerate

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_we && ({work_r[WB].count_high, work_r[WB].count_low} != '0) |->
      (work_r[WB].lat_min <= work_r[WB].lat_max))
  else $error("vt_lat: latency minimum above maximum");
`endif

endmodule
