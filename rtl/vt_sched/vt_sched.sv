// Stream scheduler: frame generation and the time-ordered launch queue.
module vt_sched
  import vt_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  stime_t                i_stime,
    input  stream_cmd_t           i_cmd,
    input  logic                  i_commit,
    input  logic                  i_gen_bank,
    output tbl_req_t              o_tbl_req,
    input  tbl_rsp_t              i_tbl_rsp,
    output logic                  o_desc_valid,
    output tx_desc_t              o_desc,
    input  logic                  i_desc_ready,
    output logic [TX_STREAMS-1:0] o_running
);

endmodule
