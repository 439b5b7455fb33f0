// Frame builder: template read, payload fill and 512-bit frame beats.
module vt_fbld
  import vt_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_desc_valid,
    input  tx_desc_t    i_desc,
    output logic        o_desc_ready,
    output tbl_req_t    o_tbl_req,
    input  tbl_rsp_t    i_tbl_rsp,
    output logic        o_cfg_done_valid,
    output logic        o_cfg_done_bank,
    input  win_req_t    i_tpl_win_req,
    output win_rsp_t    o_tpl_win_rsp,
    output logic        o_beat_valid,
    output beat_t       o_beat,
    output frame_info_t o_info,
    input  logic        i_beat_ready
);

endmodule
