// Shared sizes and types of the analyzer read-modify-write pipelines.
package vt_an_pkg;
  import vt_pkg::*;

  localparam int AN_STREAM_W = RX_SID_W;
  localparam int AN_EPOCH_W = 3;
  localparam int AN_WORD_W = 5;
  localparam int AN_WB = 7;  // stage that writes the state RAM back
  localparam int AN_LAT_W = 40;  // latency, 32.8 fixed point nanoseconds

  // Latency histogram
  localparam int AN_EDGES = AN_LAT_EDGES;
  localparam int AN_BINS = AN_EDGES + 1;
  localparam int AN_BIN_W = 40;
  localparam int AN_BIN_INDEX_W = $clog2(AN_BINS);

  // What the forwarding match needs to know of an op in flight
  typedef struct packed {
    logic                   track;
    logic [AN_STREAM_W-1:0] stream;
    logic [AN_EPOCH_W-1:0]  state_epoch;
    logic [AN_EPOCH_W-1:0]  count_epoch;
  } an_tag_t;

  // Where an op in flight stands against the last snapshot: accepted before
  // it, and whether its state and counter epochs were current then.
  typedef struct packed {
    logic pre;
    logic state_ok;
    logic count_ok;
  } an_snap_t;

  // A snapshot marks every op that is past stage 0 in its cycle.
  function automatic an_snap_t snap_mark(
      input an_snap_t snap, input logic snapshot, input logic [AN_EPOCH_W-1:0] op_state_epoch,
      input logic [AN_EPOCH_W-1:0] op_count_epoch, input logic [AN_EPOCH_W-1:0] state_epoch,
      input logic [AN_EPOCH_W-1:0] count_epoch);
    an_snap_t result;
    result = snap;
    if (snapshot) begin
      result.pre = 1'b1;
      result.state_ok = (op_state_epoch == state_epoch);
      result.count_ok = (op_count_epoch == count_epoch);
    end
    return result;
  endfunction

  // Fields of source under mask and of base elsewhere, for the state of any unit
  let merge(base, source, mask) = (base & ~mask) | (source & mask);

endpackage
