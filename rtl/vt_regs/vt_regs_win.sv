// Memory window requests of host accesses and the answer of the window in use.
module vt_regs_win
  import vt_pkg::*;
  import vt_regs_pkg::*;
#(
    parameter int ADDR_W = 20
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // ACCESS
    input  logic                  i_start,        // the engine enters its window wait
    input  area_e                 i_area,
    input  logic                  i_res_lat,      // a result access for the latency unit
    input  logic                  i_we,
    input  logic     [ADDR_W-1:0] i_addr,
    input  logic     [      31:0] i_wdata,
    output logic                  o_ack,
    output logic                  o_err,
    output logic     [      31:0] o_rdata,
    // WINDOWS
    output win_req_t              o_tpl_win_req,
    input  win_rsp_t              i_tpl_win_rsp,
    output win_req_t              o_seq_win_req,
    input  win_rsp_t              i_seq_win_rsp,
    output win_req_t              o_lat_win_req,
    input  win_rsp_t              i_lat_win_rsp,
    output win_req_t              o_cnt_win_req,
    input  win_rsp_t              i_cnt_win_rsp,
    output win_req_t              o_cap_win_req,
    input  win_rsp_t              i_cap_win_rsp
);

  localparam logic [ADDR_W-1:0] CNT_BASE = 20'h0_0400;
  localparam logic [ADDR_W-1:0] TPL_BASE = 20'h2_0000;
  localparam logic [ADDR_W-1:0] RES_BASE = 20'h4_0000;

  win_req_t tpl_req_r;
  win_req_t tpl_req_nxt;
  win_req_t seq_req_r;
  win_req_t seq_req_nxt;
  win_req_t lat_req_r;
  win_req_t lat_req_nxt;
  win_req_t cnt_req_r;
  win_req_t cnt_req_nxt;
  win_req_t cap_req_r;
  win_req_t cap_req_nxt;

  // ANSWER
  always_comb begin
    o_ack   = 1'b0;
    o_err   = 1'b0;
    o_rdata = '0;
    case (i_area)
      AREA_TPL: begin
        o_ack   = i_tpl_win_rsp.ack;
        o_err   = i_tpl_win_rsp.err;
        o_rdata = i_tpl_win_rsp.rdata;
      end
      AREA_RES: begin
        if (i_res_lat) begin
          o_ack   = i_lat_win_rsp.ack;
          o_err   = i_lat_win_rsp.err;
          o_rdata = i_lat_win_rsp.rdata;
        end else begin
          o_ack   = i_seq_win_rsp.ack;
          o_err   = i_seq_win_rsp.err;
          o_rdata = i_seq_win_rsp.rdata;
        end
      end
      AREA_CNT: begin
        o_ack   = i_cnt_win_rsp.ack;
        o_err   = i_cnt_win_rsp.err;
        o_rdata = i_cnt_win_rsp.rdata;
      end
      AREA_CAP: begin
        o_ack   = i_cap_win_rsp.ack;
        o_err   = i_cap_win_rsp.err;
        o_rdata = i_cap_win_rsp.rdata;
      end
      default: begin
        o_ack = 1'b0;
      end
    endcase
  end

  // REQUESTS
  // Each request holds until its ack. The window offset drops the base.
  always_comb begin
    tpl_req_nxt = tpl_req_r;
    seq_req_nxt = seq_req_r;
    lat_req_nxt = lat_req_r;
    cnt_req_nxt = cnt_req_r;
    cap_req_nxt = cap_req_r;

    if (i_tpl_win_rsp.ack) begin
      tpl_req_nxt.valid = 1'b0;
    end
    if (i_seq_win_rsp.ack) begin
      seq_req_nxt.valid = 1'b0;
    end
    if (i_lat_win_rsp.ack) begin
      lat_req_nxt.valid = 1'b0;
    end
    if (i_cnt_win_rsp.ack) begin
      cnt_req_nxt.valid = 1'b0;
    end
    if (i_cap_win_rsp.ack) begin
      cap_req_nxt.valid = 1'b0;
    end

    if (i_start) begin
      case (i_area)
        AREA_TPL: begin
          tpl_req_nxt.valid = 1'b1;
          tpl_req_nxt.we = i_we;
          tpl_req_nxt.addr = i_addr - TPL_BASE;
          tpl_req_nxt.wdata = i_wdata;
        end
        AREA_RES: begin
          if (i_res_lat) begin
            lat_req_nxt.valid = 1'b1;
            lat_req_nxt.we = 1'b0;
            lat_req_nxt.addr = i_addr - RES_BASE;
            lat_req_nxt.wdata = '0;
          end else begin
            seq_req_nxt.valid = 1'b1;
            seq_req_nxt.we = 1'b0;
            seq_req_nxt.addr = i_addr - RES_BASE;
            seq_req_nxt.wdata = '0;
          end
        end
        AREA_CAP: begin
          cap_req_nxt.valid = 1'b1;
          cap_req_nxt.we = i_we;
          cap_req_nxt.addr = i_addr;
          cap_req_nxt.wdata = i_wdata;
        end
        default: begin
          cnt_req_nxt.valid = 1'b1;
          cnt_req_nxt.we = 1'b0;
          cnt_req_nxt.addr = i_addr - CNT_BASE;
          cnt_req_nxt.wdata = '0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tpl_req_r <= '0;
      seq_req_r <= '0;
      lat_req_r <= '0;
      cnt_req_r <= '0;
      cap_req_r <= '0;
    end else begin
      tpl_req_r <= tpl_req_nxt;
      seq_req_r <= seq_req_nxt;
      lat_req_r <= lat_req_nxt;
      cnt_req_r <= cnt_req_nxt;
      cap_req_r <= cap_req_nxt;
    end
  end

  assign o_tpl_win_req = tpl_req_r;
  assign o_seq_win_req = seq_req_r;
  assign o_lat_win_req = lat_req_r;
  assign o_cnt_win_req = cnt_req_r;
  assign o_cap_win_req = cap_req_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tpl_req_r.valid, seq_req_r.valid, lat_req_r.valid, cnt_req_r.valid}
  ))
  else $error("vt_regs_win: two window requests at once");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tpl_req_r.valid && !i_tpl_win_rsp.ack |=> tpl_req_r.valid && $stable(
      tpl_req_r
  ))
  else $error("vt_regs_win: template request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_req_r.valid && !i_seq_win_rsp.ack |=> seq_req_r.valid && $stable(
      seq_req_r
  ))
  else $error("vt_regs_win: sequence request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lat_req_r.valid && !i_lat_win_rsp.ack |=> lat_req_r.valid && $stable(
      lat_req_r
  ))
  else $error("vt_regs_win: latency request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cnt_req_r.valid && !i_cnt_win_rsp.ack |=> cnt_req_r.valid && $stable(
      cnt_req_r
  ))
  else $error("vt_regs_win: counter request changed before its ack");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_req_r.valid && !i_cap_win_rsp.ack |=> cap_req_r.valid && $stable(
      cap_req_r
  ))
  else $error("vt_regs_win: capture request changed before its ack");
`endif

endmodule
