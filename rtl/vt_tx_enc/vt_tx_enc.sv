// Transmit MII encoder: FIFO, launch gate, DIC, timestamp patch and FCS.
module vt_tx_enc
  import vt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_beat_valid,
    input  beat_t             i_beat,
    input  frame_info_t       i_info,
    output logic              o_beat_ready,
    input  stime_t            i_stime,
    input  ts_t               i_col_ts     [COL_N],
    input  logic        [7:0] i_ipg,
    output logic [MII_DW-1:0] o_mii_data,
    output logic [MII_CW-1:0] o_mii_ctrl,
    output tx_evt_t           o_evt
);

endmodule
