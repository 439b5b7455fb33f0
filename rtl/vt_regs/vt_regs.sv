// Host register file, stream and analyzer shadow tables, and memory windows.
module vt_regs
  import vt_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // AXI4-LITE
    input  logic                  i_axil_awvalid,
    output logic                  o_axil_awready,
    input  logic [          19:0] i_axil_awaddr,
    input  logic [           2:0] i_axil_awprot,
    input  logic                  i_axil_wvalid,
    output logic                  o_axil_wready,
    input  logic [          31:0] i_axil_wdata,
    input  logic [           3:0] i_axil_wstrb,
    output logic                  o_axil_bvalid,
    input  logic                  i_axil_bready,
    output logic [           1:0] o_axil_bresp,
    input  logic                  i_axil_arvalid,
    output logic                  o_axil_arready,
    input  logic [          19:0] i_axil_araddr,
    input  logic [           2:0] i_axil_arprot,
    output logic                  o_axil_rvalid,
    input  logic                  i_axil_rready,
    output logic [          31:0] o_axil_rdata,
    output logic [           1:0] o_axil_rresp,
    // PATH RESETS
    output logic                  o_tx_rst_n,
    output logic                  o_rx_rst_n,
    // TIME OF DAY
    output tod_ctrl_t             o_tod_ctrl,
    input  tod_stat_t             i_tod_stat,
    // SCHEDULER
    output stream_cmd_t           o_stream_cmd,
    output logic                  o_commit,
    output logic                  o_gen_bank,
    input  logic [TX_STREAMS-1:0] i_stream_running,
    input  tbl_req_t              i_gen_tbl_req,
    output tbl_rsp_t              o_gen_tbl_rsp,
    input  logic                  i_release_valid,
    input  logic                  i_release_bank,
    // FRAME BUILDER
    input  tbl_req_t              i_bld_tbl_req,
    output tbl_rsp_t              o_bld_tbl_rsp,
    input  logic                  i_bld_done_valid,
    input  logic                  i_bld_done_bank,
    output win_req_t              o_tpl_win_req,
    input  win_rsp_t              i_tpl_win_rsp,
    // PORT
    output logic [           7:0] o_port_ipg,
    // ANALYZER
    output an_cfg_t               o_an_cfg,
    output logic                  o_rx_state_clear,
    output logic                  o_rx_cnt_clear,
    output win_req_t              o_seq_win_req,
    input  win_rsp_t              i_seq_win_rsp,
    output win_req_t              o_lat_win_req,
    input  win_rsp_t              i_lat_win_rsp,
    // PORT STATISTICS
    output logic                  o_snapshot,
    output logic                  o_cnt_clear,
    output win_req_t              o_cnt_win_req,
    input  win_rsp_t              i_cnt_win_rsp
);

endmodule
