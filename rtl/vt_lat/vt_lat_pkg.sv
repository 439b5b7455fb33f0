// Sizes, stages and types of the latency state pipeline.
package vt_lat_pkg;
  import vt_pkg::*;
  import vt_an_pkg::*;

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

  typedef lat_state_t [GROUPS-1:0] lat_groups_t;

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

  // Forwarding masks of stages 0 and 1
  localparam lat_state_t COUNT_START = count_mask('0, 1'b0);
  localparam lat_state_t COUNT_KEEP = count_mask('1, 1'b0) ^ COUNT_START;
  localparam lat_groups_t GROUP_FIELDS = {
    group_mask(4), group_mask(3), group_mask(2), group_mask(1), group_mask(0)
  };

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

endpackage
