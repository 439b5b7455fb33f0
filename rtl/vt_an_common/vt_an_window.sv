// Results window front end of an analyzer unit.
module vt_an_window
  import vt_pkg::*;
  import vt_an_pkg::*;
#(
    parameter logic UNIT_SELECT = 1'b0,  // address bit that picks this unit
    parameter logic HIST_WINDOW = 1'b0   // the unit also answers the histogram window
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  win_req_t                   i_win_req,       // reads only, write data is ignored
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       i_rec_valid,
    input  logic                       i_hold,          // reads wait for a snapshot to settle
    input  logic                       i_answer_valid,
    input  logic     [           31:0] i_answer_data,
    output logic                       o_read,
    output logic     [AN_STREAM_W-1:0] o_read_stream,
    output logic     [AN_STREAM_W-1:0] o_ram_stream,    // o_read_stream while a read waits, else 0
    output logic     [  AN_WORD_W-1:0] o_read_word,
    output logic                       o_read_hist,
    output win_rsp_t                   o_win_rsp
);

  // CONSTANTS
  localparam int WORD_LSB = 2;
  localparam int STREAM_LSB = WORD_LSB + AN_WORD_W;
  localparam int SPARE_LSB = STREAM_LSB + AN_STREAM_W;
  localparam int SPARE_W = WIN_AW - SPARE_LSB;
  localparam int UNIT_BIT = STREAM_LSB - 1;

  localparam logic [SPARE_W-1:0] SPARE_ZERO = '0;
  localparam logic [SPARE_W-1:0] SPARE_HIST = SPARE_W'(1);  // histograms follow the results

  // STATE
  logic busy_r;
  logic busy_nxt;
  logic pending_r;
  logic pending_nxt;
  logic [AN_STREAM_W-1:0] stream_r;
  logic [AN_STREAM_W-1:0] stream_nxt;
  logic [AN_WORD_W-1:0] word_r;
  logic [AN_WORD_W-1:0] word_nxt;
  logic hist_r;
  logic hist_nxt;
  logic [AN_STREAM_W-1:0] ram_stream_r;
  win_rsp_t rsp_r;
  win_rsp_t rsp_nxt;

  // READ SLOT
  // The read takes the state pipeline in a cycle without a record.
  assign o_read = pending_r && !i_rec_valid && !i_hold;
  assign o_read_stream = stream_r;
  assign o_ram_stream = ram_stream_r;
  assign o_read_word = word_r;
  assign o_read_hist = hist_r;

  // REQUEST AND ANSWER
  always_comb begin
    logic take;
    logic bad;
    logic hist;

    take = i_win_req.valid && !busy_r && !rsp_r.ack;
    hist = HIST_WINDOW && (i_win_req.addr[WIN_AW-1:SPARE_LSB] == SPARE_HIST);
    bad = i_win_req.we || (i_win_req.addr[WORD_LSB-1:0] != '0) ||
        (!hist && (i_win_req.addr[WIN_AW-1:SPARE_LSB] != SPARE_ZERO)) ||
        (!hist && (i_win_req.addr[UNIT_BIT] != UNIT_SELECT));

    busy_nxt = busy_r;
    pending_nxt = pending_r && !o_read;
    stream_nxt = stream_r;
    word_nxt = word_r;
    hist_nxt = hist_r;
    rsp_nxt = '0;

    if (take && bad) begin
      rsp_nxt.ack = 1'b1;
      rsp_nxt.err = 1'b1;
    end else if (take) begin
      busy_nxt = 1'b1;
      pending_nxt = 1'b1;
      stream_nxt = i_win_req.addr[SPARE_LSB-1:STREAM_LSB];
      word_nxt = i_win_req.addr[STREAM_LSB-1:WORD_LSB];
      hist_nxt = hist;
    end

    if (i_answer_valid) begin
      busy_nxt = 1'b0;
      rsp_nxt.ack = 1'b1;
      rsp_nxt.rdata = i_answer_data;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    stream_r <= stream_nxt;
    word_r   <= word_nxt;
    hist_r   <= hist_nxt;
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      pending_r <= 1'b0;
      rsp_r <= '0;
      ram_stream_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      pending_r <= pending_nxt;
      rsp_r <= rsp_nxt;
      ram_stream_r <= pending_nxt ? stream_nxt : '0;
    end
  end

  // OUTPUTS
  assign o_win_rsp = rsp_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rsp_r.ack && $past(rsp_r.ack)))
  else $error("%m: window ack longer than one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read |-> !i_rec_valid)
  else $error("%m: host read issued beside a record");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_answer_valid |-> busy_r)
  else $error("%m: read answer without a request");
`endif

endmodule
