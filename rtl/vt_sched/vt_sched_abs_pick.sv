// Pick of the next absolute-time key operation, with loads and searches first.
module vt_sched_abs_pick
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TX_STREAMS-1:0] i_want,
    input  logic [TX_STREAMS-1:0] i_urgent,       // part of a load, within i_want
    output logic                  o_fetch,        // RAM reads start for the chosen stream
    output logic                  o_issue,
    output logic [  TX_SID_W-1:0] o_issue_stream
);

  // The lowest stream with work of each group of 16 is found, an urgent one
  // ahead of the others, and then the groups take turns, starting after the
  // last one chosen. Groups with urgent work go first. The choice is
  // registered so that the RAM reads of the issue start from a flip-flop,
  // and it issues in the next cycle if the stream still has work. The stream
  // chosen in the cycle before is passed over, because it is not busy until
  // the cycle after its issue.
  localparam int GROUP_W = 16;
  localparam int GROUPS = TX_STREAMS / GROUP_W;
  localparam int MEMBER_W = $clog2(GROUP_W);
  localparam int GROUP_IDX_W = $clog2(GROUPS);

  logic                   chosen_valid_r;
  logic [   TX_SID_W-1:0] chosen_stream_r;
  logic [ TX_STREAMS-1:0] open_want;
  logic [ TX_STREAMS-1:0] open_urgent;
  logic [     GROUPS-1:0] group_any;
  logic [     GROUPS-1:0] group_urgent;
  logic [   MEMBER_W-1:0] group_member                  [GROUPS];
  logic [GROUP_IDX_W-1:0] turn_r;  // group served first
  logic                   choose;
  logic [GROUP_IDX_W-1:0] choose_group;
  logic                   choose_urgent;

  // GROUP WINNERS
  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      open_want[s]   = i_want[s] && !(chosen_valid_r && (chosen_stream_r == TX_SID_W'(s)));
      open_urgent[s] = i_urgent[s] && open_want[s];
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = (open_want[group*GROUP_W+:GROUP_W] != '0);
      group_urgent[group] = (open_urgent[group*GROUP_W+:GROUP_W] != '0);
      group_member[group] = '0;
      for (int member = GROUP_W - 1; member >= 0; member--) begin
        if (group_urgent[group] ? open_urgent[group*GROUP_W+member] :
                                  open_want[group*GROUP_W+member]) begin
          group_member[group] = MEMBER_W'(member);
        end
      end
    end
  end

  // TURNS
  always_comb begin
    choose_urgent = (group_urgent != '0);
    choose = 1'b0;
    choose_group = '0;
    for (int offset = GROUPS - 1; offset >= 0; offset--) begin
      if (choose_urgent ? group_urgent[GROUP_IDX_W'(turn_r+GROUP_IDX_W'(offset))] :
                          group_any[GROUP_IDX_W'(turn_r+GROUP_IDX_W'(offset))]) begin
        choose = 1'b1;
        choose_group = GROUP_IDX_W'(turn_r + GROUP_IDX_W'(offset));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r          <= '0;
      chosen_valid_r  <= 1'b0;
      chosen_stream_r <= '0;
    end else begin
      chosen_valid_r <= choose;
      chosen_stream_r <= (TX_SID_W'(choose_group) << MEMBER_W) |
          TX_SID_W'(group_member[choose_group]);
      if (choose) begin
        turn_r <= choose_group + 1'b1;
      end
    end
  end

  // ISSUE
  assign o_fetch        = i_rst_n && chosen_valid_r;
  assign o_issue        = chosen_valid_r && i_want[chosen_stream_r];
  assign o_issue_stream = chosen_stream_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_urgent & ~i_want) == '0)
  else $error("vt_sched_abs_pick: urgent work that is not wanted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> i_want[o_issue_stream])
  else $error("vt_sched_abs_pick: issue of a stream without work");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue && $past(
      o_issue
  ) |-> (o_issue_stream != $past(
      o_issue_stream
  )))
  else $error("vt_sched_abs_pick: one stream issued in two consecutive cycles");
`endif

endmodule
