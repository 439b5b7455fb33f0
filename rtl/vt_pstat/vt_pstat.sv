// Port statistics: 64-bit counters, snapshot and last-second rates.
module vt_pstat
  import vt_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  tx_evt_t  i_tx_evt,
    input  logic     i_tx_nofit,
    input  logic     i_stat_valid [2],
    input  rx_rec_t  i_stat_rec   [2],
    input  logic     i_sec_tick,
    input  logic     i_snapshot,
    input  logic     i_clear,
    input  win_req_t i_win_req,
    output win_rsp_t o_win_rsp
);

endmodule
