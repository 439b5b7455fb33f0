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
  localparam int STAGES = 2;  // registers from the record to the outputs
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
    logic [SEC_W-1:0]       sec_diff;
    logic [NS_W:0]          ns_diff;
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

  pre_op_t pre_r  [  1:STAGES];
  pre_op_t pre_nxt[0:STAGES-1];

  // DIFFERENCES
  always_comb begin
    pre_op_t pre;

    pre = '0;
    pre.track = i_rec_valid && i_rec.sig_ok && (i_rec.stream < STREAM_LIMIT);
    pre.read = i_read;
    pre.hist = i_read_hist;
    pre.index = i_read ? i_read_stream : i_rec.stream[AN_STREAM_W-1:0];
    pre.word = i_read_word;
    pre.sec_diff = i_rec.rx_ts.sec - i_rec.tx_ts.sec;
    pre.ns_diff = {1'b0, i_rec.rx_ts.ns} - {1'b0, i_rec.tx_ts.ns};
    pre.ns_ok = i_rec.tx_ts.ns < NS_PER_SEC;
    pre.frac = i_rec.rx_ts.frac;
    pre_nxt[0] = pre;
  end

  // NANOSECOND BORROW
  always_comb begin
    pre_op_t pre;

    pre = pre_r[1];
    if (pre.ns_diff[NS_W]) begin
      pre.ns_diff  = pre.ns_diff + {1'b0, NS_PER_SEC};
      pre.sec_diff = pre.sec_diff - 1'b1;
    end
    pre_nxt[1] = pre;
  end

  // SECONDS TO NANOSECONDS AND RANGE
  // Receive nanoseconds are below 10^9, so after the borrow a valid latency
  // has a seconds difference of 0 to SEC_MAX and the table covers it.
  always_comb begin
    logic [NS_W:0] lat_ns;
    logic sec_ok;

    sec_ok = (pre_r[STAGES].sec_diff <= SEC_LIMIT);
    lat_ns = {1'b0, sec_to_ns(pre_r[STAGES].sec_diff[2:0])} +
        {1'b0, pre_r[STAGES].ns_diff[NS_W-1:0]};

    o_track = pre_r[STAGES].track;
    o_read = pre_r[STAGES].read;
    o_hist = pre_r[STAGES].hist;
    o_index = pre_r[STAGES].index;
    o_word = pre_r[STAGES].word;
    o_lat_ok = pre_r[STAGES].ns_ok && sec_ok && !lat_ns[NS_W];
    o_lat = {lat_ns[NS_W-1:0], pre_r[STAGES].frac};
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    for (int j = 1; j <= STAGES; j++) begin
      pre_r[j] <= pre_nxt[j-1];
    end
    if (!i_rst_n) begin
      for (int j = 1; j <= STAGES; j++) begin
        pre_r[j].track <= 1'b0;
        pre_r[j].read  <= 1'b0;
      end
    end
  end

endmodule
