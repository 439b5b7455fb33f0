// Receive MII decoder: delineation, stamps, FCS, signature and frame records.
module vt_rx_dec
  import vt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [MII_DW-1:0] i_mii_data,
    input  logic [MII_CW-1:0] i_mii_ctrl,
    input  rx_ts_t            i_col_ts      [COL_N],
    input  an_cfg_t           i_cfg,
    output logic              o_stat_valid  [2],
    output rx_rec_t           o_stat_rec    [2],
    output logic              o_rec_valid,
    output rx_rec_t           o_rec
);

endmodule
