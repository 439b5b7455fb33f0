// Latency and delay variation per stream.
module vt_lat
  import vt_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_rec_valid,
    input  rx_rec_t  i_rec,
    input  logic     i_state_clear,
    input  logic     i_cnt_clear,
    input  win_req_t i_win_req,
    output win_rsp_t o_win_rsp
);

endmodule
