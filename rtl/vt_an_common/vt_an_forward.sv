// Forwarding match of a new op against the older updates in flight.
module vt_an_forward
  import vt_an_pkg::*;
#(
    parameter int WB = AN_WB  // write-back stage of the unit
) (
    input  logic                      i_enable,
    input  logic    [AN_STREAM_W-1:0] i_stream,
    input  logic    [ AN_EPOCH_W-1:0] i_state_epoch,
    input  logic    [ AN_EPOCH_W-1:0] i_count_epoch,
    input  an_tag_t [           WB:1] i_stage,
    output logic    [           WB:1] o_fwd,
    output logic                      o_fwd_count
);

  logic [WB:1] hit;
  logic [WB:1] count_same;

  // YOUNGEST MATCHING UPDATE
  // Only updates of the current state epoch match, so none from before a
  // state clear is forwarded.
  always_comb begin
    for (int k = 1; k <= WB; k++) begin
      hit[k] = i_stage[k].track && (i_stage[k].stream == i_stream) &&
          (i_stage[k].state_epoch == i_state_epoch);
      count_same[k] = (i_stage[k].count_epoch == i_count_epoch);
    end

    o_fwd = '0;
    if (i_enable) begin
      o_fwd = hit & (~hit + 1'b1);
    end
    o_fwd_count = |(o_fwd & count_same);
  end

endmodule
