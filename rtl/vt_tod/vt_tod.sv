// Time of day, schedule time and the column time views.
module vt_tod
  import vt_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_pps,
    input  tod_ctrl_t i_ctrl,
    output tod_stat_t o_stat,
    output stime_t    o_stime,
    output ts_t       o_tx_col_ts [COL_N],
    output rx_ts_t    o_rx_col_ts [COL_N],
    output logic      o_sec_tick
);

endmodule
