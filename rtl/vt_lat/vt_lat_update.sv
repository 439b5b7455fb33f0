// Stages 2 to 6 of the latency pipeline: the field group updates.
module vt_lat_update
  import vt_pkg::*;
  import vt_an_pkg::*;
  import vt_lat_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  lat_op_t    [WB-1:ST_FIRST] i_op,
    input  lat_state_t [  WB:ST_FIRST] i_work,
    output lat_op_t    [WB-1:ST_FIRST] o_op,
    output lat_state_t [WB-1:ST_FIRST] o_work
);

  // FORWARDING IN LATER STAGES
  // From stage 2 on, a group can only still be missing from the update just
  // ahead of its own stage, so each group has a single source per stage. The
  // select of the group that is updated in the stage is decoded a cycle
  // early, because it drives several hundred loads ahead of the carry chains.
  lat_state_t base[ST_FIRST:WB-1];

  for (genvar stage = ST_FIRST; stage < WB; stage++) begin : g_forward
    always_comb begin
      lat_state_t work;

      work = i_work[stage];
      if (i_op[stage].next_keep) begin
        work = merge(work, i_work[stage+1], group_mask(stage - ST_FIRST));
      end
      if (i_op[stage].next_clear) begin
        work = merge(work, count_mask(i_work[stage+1], 1'b0), group_mask(stage - ST_FIRST));
      end
      for (int group = stage - ST_FIRST + 1; group < GROUPS; group++) begin
        if (i_op[stage].fwd[ST_FIRST+group+1-stage]) begin
          work = merge(work, count_mask(i_work[ST_FIRST+group+1], i_op[stage].fwd_count),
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

    op = i_op[ST_FIRST];
    work = base[ST_FIRST];

    sample = op.track && op.lat_ok;
    op.last_old = work.last;
    op.use_pdv = sample && work.has_last;

    // The last latency survives counter clears, so it has no initial value.
    rise_own = {1'b0, op.lat[PDV_HALF_W-1:0]} - {1'b0, i_work[ST_FIRST].last[PDV_HALF_W-1:0]};
    rise_next = {1'b0, op.lat[PDV_HALF_W-1:0]} - {1'b0, i_work[ST_FIRST+1].last[PDV_HALF_W-1:0]};
    fall_own = {1'b0, i_work[ST_FIRST].last[PDV_HALF_W-1:0]} - {1'b0, op.lat[PDV_HALF_W-1:0]};
    fall_next = {1'b0, i_work[ST_FIRST+1].last[PDV_HALF_W-1:0]} - {1'b0, op.lat[PDV_HALF_W-1:0]};
    {op.rise_borrow, op.rise_low} = op.fwd[1] ? rise_next : rise_own;
    {op.fall_borrow, op.fall_low} = op.fwd[1] ? fall_next : fall_own;

    // Both candidates are compared, so that the forwarding select only
    // picks a result and stays off the comparators.
    below_own = op.lat < i_work[ST_FIRST].lat_min;
    above_own = op.lat > i_work[ST_FIRST].lat_max;
    below_next = op.fwd_count ? (op.lat < i_work[ST_FIRST+1].lat_min) : (op.lat != '1);
    above_next = op.fwd_count ? (op.lat > i_work[ST_FIRST+1].lat_max) : (op.lat != '0);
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

    o_op[ST_FIRST]   = op;
    o_work[ST_FIRST] = work;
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

    op = i_op[ST_SECOND];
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

    o_op[ST_SECOND] = op;
    o_work[ST_SECOND] = work;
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

    op = i_op[ST_PDV];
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

    below_own  = op.pdv < i_work[ST_PDV].pdv_min;
    above_own  = op.pdv > i_work[ST_PDV].pdv_max;
    below_next = op.fwd_count ? (op.pdv < i_work[ST_PDV+1].pdv_min) : (op.pdv != '1);
    above_next = op.fwd_count ? (op.pdv > i_work[ST_PDV+1].pdv_max) : (op.pdv != '0);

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

    o_op[ST_PDV] = op;
    o_work[ST_PDV] = work;
  end

  // STAGE 5: HIGH HALVES OF THE BINS, MIDDLE DELAY VARIATION SUM PIECE
  always_comb begin
    lat_op_t op;
    lat_state_t work;
    logic [SUM_MID_W-1:0] sum_add;

    op   = i_op[ST_PDV_MID];
    work = base[ST_PDV_MID];

    for (int b = 0; b < BINS; b++) begin
      if (op.carry_bin && (op.bin == BIN_INDEX_W'(b))) begin
        work.hist_high[b] = work.hist_high[b] + 1'b1;
      end
    end

    sum_add = op.use_pdv ? SUM_MID_W'(op.pdv[LAT_W-1:SUM_LOW_W]) : '0;
    {op.carry_pdv_mid, work.pdv_sum_mid} = {1'b0, work.pdv_sum_mid} + {1'b0, sum_add} +
        (SUM_MID_W + 1)'(op.carry_pdv);

    o_op[ST_PDV_MID] = op;
    o_work[ST_PDV_MID] = work;
  end

  // STAGE 6: TOP DELAY VARIATION SUM PIECE
  always_comb begin
    lat_op_t op;
    lat_state_t work;

    op = i_op[ST_PDV_TOP];
    work = base[ST_PDV_TOP];
    work.pdv_sum_top = work.pdv_sum_top + SUM_TOP_W'(op.carry_pdv_mid);

    o_op[ST_PDV_TOP] = op;
    o_work[ST_PDV_TOP] = work;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op[ST_PDV].carry_bin |-> (i_op[ST_PDV].track && i_op[ST_PDV].lat_ok))
  else $error("vt_lat_update: bin carry without a sample");
`endif

endmodule
