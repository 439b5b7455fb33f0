// Latency of a record from its stamps, ahead of the latency state pipeline.
module vt_lat_diff
  import vt_pkg::*;
  import vt_an_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_rec_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  rx_rec_t                   i_rec,          // only the stamps and the stream are used
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      i_read,
    input  logic    [AN_STREAM_W-1:0] i_read_stream,
    input  logic    [  AN_WORD_W-1:0] i_read_word,
    input  logic                      i_read_hist,
    output logic                      o_track,
    output logic                      o_read,
    output logic                      o_hist,
    output logic    [AN_STREAM_W-1:0] o_index,
    output logic    [  AN_WORD_W-1:0] o_word,
    output logic                      o_lat_ok,
    output logic    [   AN_LAT_W-1:0] o_lat
);

  // CONSTANTS
  localparam int SEC_MAX = 4;  // seconds difference of a valid latency

  localparam logic [SIG_SID_W-1:0] STREAM_LIMIT = SIG_SID_W'(RX_STREAMS);
  localparam logic [SEC_W-1:0] SEC_LIMIT = SEC_MAX;

  // TYPES
  typedef struct packed {
    logic                   track;
    logic                   read;
    logic                   hist;
    logic [AN_STREAM_W-1:0] index;
    logic [AN_WORD_W-1:0]   word;
    logic [SEC_W-1:0]       rx_sec;
    logic [NS_W-1:0]        rx_ns;
    logic [SEC_W-1:0]       tx_sec;
    logic [NS_W-1:0]        tx_ns;
    logic [RX_FRAC_W-1:0]   frac;
  } stamp_op_t;

  typedef struct packed {
    logic                   track;
    logic                   read;
    logic                   hist;
    logic [AN_STREAM_W-1:0] index;
    logic [AN_WORD_W-1:0]   word;
    logic                   borrow;           // receive nanoseconds below transmit
    logic [NS_W:0]          ns_plain;
    logic [NS_W:0]          ns_wrapped;       // the same plus 10^9
    logic                   sec_plain_ok;
    logic [2:0]             sec_plain;
    logic                   sec_borrowed_ok;
    logic [2:0]             sec_borrowed;     // the same less one
    logic                   ns_ok;
    logic [RX_FRAC_W-1:0]   frac;
  } pre_op_t;

  // Seconds difference times 10^9 for the valid range
  function automatic logic [NS_W-1:0] sec_to_ns(input logic [2:0] seconds);
    logic [NS_W-1:0] value;
    case (seconds)
      3'd0: value = 32'd0;
      3'd1: value = 32'd1_000_000_000;
      3'd2: value = 32'd2_000_000_000;
      3'd3: value = 32'd3_000_000_000;
      default: value = 32'd4_000_000_000;
    endcase
    return value;
  endfunction

  stamp_op_t stamp_r;
  stamp_op_t stamp_nxt;
  pre_op_t   pre_r;
  pre_op_t   pre_nxt;

  // STAMPS
  // The record is registered as it arrives, because its stamps reach the
  // port late in the cycle and the differences left the first register
  // short of the clock.
  always_comb begin
    stamp_nxt = '0;
    stamp_nxt.track = i_rec_valid && i_rec.sig_ok && (i_rec.stream < STREAM_LIMIT);
    stamp_nxt.read = i_read;
    stamp_nxt.hist = i_read_hist;
    stamp_nxt.index = i_read ? i_read_stream : i_rec.stream[AN_STREAM_W-1:0];
    stamp_nxt.word = i_read_word;
    stamp_nxt.rx_sec = i_rec.rx_ts.sec;
    stamp_nxt.rx_ns = i_rec.rx_ts.ns;
    stamp_nxt.tx_sec = i_rec.tx_ts.sec;
    stamp_nxt.tx_ns = i_rec.tx_ts.ns;
    stamp_nxt.frac = i_rec.rx_ts.frac;
  end

  // DIFFERENCES
  // Both outcomes of the nanosecond borrow are formed side by side and
  // picked in the next stage, which keeps the select off the carry chains.
  always_comb begin
    logic [SEC_W-1:0] sec_plain;
    logic [SEC_W-1:0] sec_borrowed;

    sec_plain = stamp_r.rx_sec - stamp_r.tx_sec;
    sec_borrowed = stamp_r.rx_sec + ~stamp_r.tx_sec;

    pre_nxt = '0;
    pre_nxt.track = stamp_r.track;
    pre_nxt.read = stamp_r.read;
    pre_nxt.hist = stamp_r.hist;
    pre_nxt.index = stamp_r.index;
    pre_nxt.word = stamp_r.word;
    pre_nxt.ns_plain = {1'b0, stamp_r.rx_ns} - {1'b0, stamp_r.tx_ns};
    pre_nxt.ns_wrapped = {1'b0, stamp_r.rx_ns} + {1'b0, NS_PER_SEC} - {1'b0, stamp_r.tx_ns};
    pre_nxt.borrow = pre_nxt.ns_plain[NS_W];
    pre_nxt.sec_plain_ok = (sec_plain <= SEC_LIMIT);
    pre_nxt.sec_plain = sec_plain[2:0];
    pre_nxt.sec_borrowed_ok = (sec_borrowed <= SEC_LIMIT);
    pre_nxt.sec_borrowed = sec_borrowed[2:0];
    pre_nxt.ns_ok = stamp_r.tx_ns < NS_PER_SEC;
    pre_nxt.frac = stamp_r.frac;
  end

  // SECONDS TO NANOSECONDS AND RANGE
  // Receive nanoseconds are below 10^9, so after the borrow a valid latency
  // has a seconds difference of 0 to SEC_MAX and the table covers it.
  always_comb begin
    logic [NS_W:0] lat_ns;
    logic [NS_W-1:0] ns_diff;
    logic [2:0] sec_diff;
    logic sec_ok;

    ns_diff = pre_r.borrow ? pre_r.ns_wrapped[NS_W-1:0] : pre_r.ns_plain[NS_W-1:0];
    sec_diff = pre_r.borrow ? pre_r.sec_borrowed : pre_r.sec_plain;
    sec_ok = pre_r.borrow ? pre_r.sec_borrowed_ok : pre_r.sec_plain_ok;
    lat_ns = {1'b0, sec_to_ns(sec_diff)} + {1'b0, ns_diff};

    o_track = pre_r.track;
    o_read = pre_r.read;
    o_hist = pre_r.hist;
    o_index = pre_r.index;
    o_word = pre_r.word;
    o_lat_ok = pre_r.ns_ok && sec_ok && !lat_ns[NS_W];
    o_lat = {lat_ns[NS_W-1:0], pre_r.frac};
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    stamp_r <= stamp_nxt;
    pre_r   <= pre_nxt;
    if (!i_rst_n) begin
      stamp_r.track <= 1'b0;
      stamp_r.read  <= 1'b0;
      pre_r.track   <= 1'b0;
      pre_r.read    <= 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stamp_r.track && stamp_r.read))
  else $error("vt_lat_diff: record and read in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pre_r.track && pre_r.ns_ok && pre_r.borrow |-> !pre_r.ns_wrapped[NS_W])
  else $error("vt_lat_diff: nanoseconds difference left negative");
`endif

endmodule
