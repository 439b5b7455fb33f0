// Sequence analyzer: per-stream classification with forwarding.
module vt_seq_an
  import vt_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_rec_valid,
    input  rx_rec_t      i_rec,
    input  an_cfg_t      i_cfg,
    input  logic         i_state_clear,
    input  logic         i_cnt_clear,
    input  win_req_t     i_win_req,
    output win_rsp_t     o_win_rsp,
    output seq_verdict_t o_verdict
);

endmodule
