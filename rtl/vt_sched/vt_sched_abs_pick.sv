// Pick of the next absolute-time key operation, with loads and searches first.
module vt_sched_abs_pick
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TX_STREAMS-1:0] i_want,
    input  logic [TX_STREAMS-1:0] i_urgent,       // part of a load, within i_want
    output logic                  o_issue,
    output logic [  TX_SID_W-1:0] o_issue_stream
);

  // The lowest stream with work of each group of 16 is registered, an urgent
  // one ahead of the others, and then the groups take turns, starting after
  // the last one served. Groups with urgent work go first. A winner that has
  // since gone busy is passed over.
  localparam int GROUP_W = 16;
  localparam int GROUPS = TX_STREAMS / GROUP_W;
  localparam int MEMBER_W = $clog2(GROUP_W);
  localparam int GROUP_IDX_W = $clog2(GROUPS);

  logic [     GROUPS-1:0] group_any_r;
  logic [     GROUPS-1:0] group_urgent_r;
  logic [   MEMBER_W-1:0] group_member_r                [GROUPS];
  logic [     GROUPS-1:0] group_take;
  logic [     GROUPS-1:0] group_take_urgent;
  logic [   TX_SID_W-1:0] group_stream                  [GROUPS];
  logic [GROUP_IDX_W-1:0] turn_r;  // group served first
  logic [GROUP_IDX_W-1:0] issue_group;
  logic                   issue_urgent;

  // TURNS
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_stream[group] = {TX_SID_W'(group) << MEMBER_W} | TX_SID_W'(group_member_r[group]);
      group_take[group] = group_any_r[group] && i_want[group_stream[group]];
      group_take_urgent[group] = group_take[group] && group_urgent_r[group];
    end
    issue_urgent = (group_take_urgent != '0);
    o_issue = 1'b0;
    issue_group = '0;
    for (int offset = GROUPS - 1; offset >= 0; offset--) begin
      if (issue_urgent ? group_take_urgent[GROUP_IDX_W'(turn_r+GROUP_IDX_W'(offset))] :
                         group_take[GROUP_IDX_W'(turn_r+GROUP_IDX_W'(offset))]) begin
        o_issue = 1'b1;
        issue_group = GROUP_IDX_W'(turn_r + GROUP_IDX_W'(offset));
      end
    end
    o_issue_stream = group_stream[issue_group];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
    end else if (o_issue) begin
      turn_r <= issue_group + 1'b1;
    end
  end

  // GROUP WINNERS
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_urgent;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group]    = (i_want[group*GROUP_W+:GROUP_W] != '0);
      group_urgent[group] = (i_urgent[group*GROUP_W+:GROUP_W] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_any_r    <= '0;
      group_urgent_r <= '0;
    end else begin
      group_any_r    <= group_any;
      group_urgent_r <= group_urgent;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_member_r[group] <= '0;
      for (int member = GROUP_W - 1; member >= 0; member--) begin
        if (group_urgent[group] ? i_urgent[group*GROUP_W+member] : i_want[group*GROUP_W+member]) begin
          group_member_r[group] <= MEMBER_W'(member);
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_urgent & ~i_want) == '0)
  else $error("vt_sched_abs_pick: urgent work that is not wanted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> i_want[o_issue_stream])
  else $error("vt_sched_abs_pick: issue of a stream without work");
`endif

endmodule
