// Frame builder modifier state: per-stream values of the four header fields.
module vt_fbld_mod
  import vt_pkg::*;
  import vt_fbld_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic      [ TX_SID_W-1:0] i_stream,
    input  logic      [         31:0] i_index,
    input  logic                      i_first,      // frame 0 of a start: seed the values
    input  mod_cfg_t  [MOD_COUNT-1:0] i_mods,
    input  logic                      i_ip_en,
    input  logic                      i_ip_v6,
    input  logic                      i_l4_en,
    input  logic      [          5:0] i_ip_offset,
    output logic                      o_valid,
    output fbld_hdr_t                 o_hdr
);

  localparam mod_rand_mat_t RAND_STEP = mod_rand_matrix(MOD_RAND_STEPS);
  localparam int STATE_W = MOD_COUNT * MOD_RAND_W;
  localparam int LIMIT_W = 34;  // signed, holds END - STEP and END + STEP

  typedef struct packed {
    mod_mode_e                 mode;
    logic [31:0]               field;  // ones in the field's bits
    logic [31:0]               first;  // r_0
    logic [31:0]               step;
    logic signed [LIMIT_W-1:0] limit;  // wrap bound of the mode
    logic [5:0]                last;
    logic [31:0]               bits;
  } mod_prep_t;

  // CONFIGURATION STAGE
  logic                      s1_valid_r;
  logic      [ TX_SID_W-1:0] s1_stream_r;
  logic                      s1_first_r;
  mod_prep_t [MOD_COUNT-1:0] s1_prep_r;
  logic                      s1_ip_en_r;
  logic                      s1_ip_v6_r;
  logic                      s1_l4_en_r;
  logic      [          4:0] s1_ip_word_r;
  mod_prep_t [MOD_COUNT-1:0] prep;

  // STATE STAGE
  logic      [  STATE_W-1:0] ram_rdata;
  logic      [  STATE_W-1:0] state_prev;
  logic      [  STATE_W-1:0] state_next;
  logic                      s2_valid_r;
  logic      [ TX_SID_W-1:0] s2_stream_r;
  logic      [  STATE_W-1:0] s2_state_r;
  logic                      s3_valid_r;
  logic      [ TX_SID_W-1:0] s3_stream_r;
  logic      [  STATE_W-1:0] s3_state_r;
  logic                      forward_s2;
  logic                      forward_s3;

  // CONFIGURATION STAGE
  // The wrap bounds are formed here so that the state stage holds one compare
  // beside the add.
  always_comb begin
    for (int index = 0; index < MOD_COUNT; index++) begin
      mod_cfg_t cfg;
      logic [31:0] field;
      logic [31:0] start;
      logic [LIMIT_W-1:0] limit;
      logic [LIMIT_W-1:0] step;

      cfg = i_mods[index];
      field = 32'hFFFF_FFFF >> (5'd31 - cfg.width);
      start = cfg.start & field;
      limit = LIMIT_W'(cfg.limit & field);
      step = LIMIT_W'(cfg.step & field);

      prep[index].mode = cfg.mode;
      prep[index].field = field;
      prep[index].step = step[31:0];
      prep[index].last = cfg.last;
      prep[index].first = start;
      prep[index].bits = field;
      prep[index].limit = limit + step;
      case (cfg.mode)
        MOD_OFF: begin
          prep[index].bits = '0;
        end
        MOD_INCREMENT: begin
          prep[index].limit = limit - step;
        end
        MOD_RANDOM: begin
          prep[index].first = (cfg.start == '0) ? '1 : cfg.start;
          prep[index].bits  = field & cfg.mask;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_stream_r  <= i_stream;
      s1_first_r   <= i_first;
      s1_prep_r    <= prep;
      s1_ip_en_r   <= i_ip_en && (i_ip_offset <= 6'(IP_OFFSET_MAX + 1));
      s1_ip_v6_r   <= i_ip_v6;
      s1_l4_en_r   <= i_l4_en;
      s1_ip_word_r <= i_ip_offset[5:1];
    end
  end

  // STATE RAM
  // A write lands two cycles after the frame's state stage, so the two frames
  // behind it take the new state from the stage registers instead.
  vt_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(TX_STREAMS)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n && s2_valid_r),
      .i_waddr(s2_stream_r),
      .i_wdata(s2_state_r),
      .i_re   (i_rst_n && i_valid),
      .i_raddr(i_stream),
      .o_rdata(ram_rdata)
  );

  assign forward_s2 = s2_valid_r && (s2_stream_r == s1_stream_r);
  assign forward_s3 = s3_valid_r && (s3_stream_r == s1_stream_r);

  always_comb begin
    if (forward_s2) begin
      state_prev = s2_state_r;
    end else if (forward_s3) begin
      state_prev = s3_state_r;
    end else begin
      state_prev = ram_rdata;
    end
  end

  // STATE STEP
  always_comb begin
    for (int index = 0; index < MOD_COUNT; index++) begin
      logic [31:0] previous;
      logic [31:0] value;
      logic [31:0] seeded;
      logic [31:0] drawn;
      logic signed [LIMIT_W-1:0] value_wide;
      logic [31:0] result;

      previous = state_prev[MOD_RAND_W*index+:MOD_RAND_W];
      value = previous & s1_prep_r[index].field;
      value_wide = LIMIT_W'(value);
      seeded = (previous == '0) ? '1 : previous;
      for (int row = 0; row < MOD_RAND_W; row++) begin
        drawn[row] = ^(RAND_STEP[row] & seeded);
      end

      case (s1_prep_r[index].mode)
        MOD_INCREMENT: begin
          result = (value_wide > s1_prep_r[index].limit) ? s1_prep_r[index].first : value + s1_prep_r[index].step;
        end
        MOD_DECREMENT: begin
          result = (value_wide < s1_prep_r[index].limit) ? s1_prep_r[index].first : value - s1_prep_r[index].step;
        end
        MOD_RANDOM: begin
          result = drawn;
        end
        default: begin
          result = previous;
        end
      endcase

      if (s1_first_r) begin
        result = s1_prep_r[index].first;
      end
      state_next[MOD_RAND_W*index+:MOD_RAND_W] = result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_stream_r <= s1_stream_r;
      s2_state_r  <= state_next;
      for (int index = 0; index < MOD_COUNT; index++) begin
        o_hdr.mods[index].value <= state_next[MOD_RAND_W*index+:MOD_RAND_W];
        o_hdr.mods[index].bits  <= s1_prep_r[index].bits;
        o_hdr.mods[index].last  <= s1_prep_r[index].last;
      end
      o_hdr.ip_en   <= s1_ip_en_r;
      o_hdr.ip_v6   <= s1_ip_v6_r;
      o_hdr.l4_en   <= s1_l4_en_r;
      o_hdr.ip_word <= s1_ip_word_r;
    end
    if (s2_valid_r) begin
      s3_stream_r <= s2_stream_r;
      s3_state_r  <= s2_state_r;
    end
  end

  assign o_valid = s2_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The state step relies on every stream's frames arriving in order and
  // without gaps from its first frame on. The frame number wraps.
  logic [31:0] check_index_r[TX_STREAMS];
  logic [TX_STREAMS-1:0] check_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_seen_r <= '0;
    end else if (i_valid) begin
      check_seen_r[i_stream]  <= 1'b1;
      check_index_r[i_stream] <= i_index;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first |->
      check_seen_r[i_stream] && (i_index == check_index_r[i_stream] + 32'd1))
  else $error("vt_fbld_mod: frame number out of sequence");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_hdr.ip_en))
  else $error("vt_fbld_mod: unknown IPv4 enable");
`endif

endmodule
