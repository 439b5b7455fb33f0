// Time-of-day keys of absolute-time streams and of frame 0 of timed starts.
module vt_sched_abs
  import vt_pkg::*;
  import vt_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input stime_t i_stime,
    input tod_t i_tod,
    input logic [INC_NS_W-1:0] i_inc_ns,
    input logic [FRAC_W-1:0] i_inc_frac,
    input logic i_slew_active,
    input logic [FRAC_W-1:0] i_slew_frac,
    // Rows of the active bank
    input logic i_cfg_write,
    input logic [TX_SID_W-1:0] i_cfg_stream,
    input abs_cfg_t i_cfg,
    output logic [TX_STREAMS-1:0] o_cfg_absolute,
    output logic [TX_STREAMS-1:0] o_cfg_timed,
    // Stream events
    input logic [TX_STREAMS-1:0] i_running,
    input logic [TX_STREAMS-1:0] i_start,
    input logic [TX_STREAMS-1:0] i_start_absolute,  // MODE and START_AT the start looks at
    input logic [TX_STREAMS-1:0] i_start_timed,
    input logic i_commit,
    input logic i_com_read_valid,
    input logic [TX_SID_W-1:0] i_com_read_stream,
    input logic i_regen,
    input logic [TX_SID_W-1:0] i_regen_stream,
    input logic i_regen_fresh,
    input logic i_regen_placed,  // frame 0 of a timed start is placed
    input logic i_flush,  // SET or STEP pending
    input logic i_jump,  // first cycle on the new base
    // Generator
    input logic i_take,
    input logic [TX_SID_W-1:0] i_take_stream,
    input logic i_gen,
    input logic [TX_SID_W-1:0] i_gen_stream,
    input logic [TX_SID_W-1:0] i_read_stream,
    output tod_t o_read_tkey,
    output logic [TX_STREAMS-1:0] o_absolute,
    output logic [TX_STREAMS-1:0] o_timed,
    output logic [TX_STREAMS-1:0] o_gen_ok,
    output logic [TX_STREAMS-1:0] o_block_none,  // no bound on the next key
    output logic [TX_STREAMS-1:0] o_block_com,  // next key bounded by the last released one
    output logic [TX_STREAMS-1:0] o_done,
    output logic o_placing,  // a key is placed: hold the release
    output logic o_place,
    output logic [TX_SID_W-1:0] o_place_stream,
    output stime_t o_place_key,
    input logic i_last_valid,
    input stime_t i_last_key,
    // Release
    input logic i_rel_valid,
    input logic [TX_SID_W-1:0] i_rel_stream,
    input logic i_rel_absolute,
    input tod_t i_rel_tod_key,
    // Skip count
    input logic [TX_SID_W-1:0] i_skip_sel,
    output logic [SKIP_W-1:0] o_skip_count
);

  localparam int GROUP_W = 16;
  localparam int GROUPS = TX_STREAMS / GROUP_W;
  localparam int MEMBER_W = $clog2(GROUP_W);
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam logic [NS_W-1:0] START_SKIP_NS = 32'd2400;
  localparam stime_t COLUMN = STIME_W'(COL_BYTES);

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_ABSOLUTE,
    KIND_TIMED
  } kind_e;

  typedef enum logic [3:0] {
    KEY_IDLE,
    KEY_WAIT,    // regenerated from the committed state at the next refresh
    KEY_INIT,    // load START
    KEY_ADVANCE, // add ABS_PERIOD
    KEY_CONVERT,
    KEY_FAR,     // more than 4,096 ns ahead, converted again at the next scan
    KEY_RETRY,   // a far key converted again
    KEY_SKIP,    // indices to skip, waiting for the divider
    KEY_READY,   // the schedule-time key is placed
    KEY_LOADED,  // START loaded for frame 0 of a timed start
    KEY_DONE     // no key before STOP is left
  } key_state_e;

  typedef enum logic [1:0] {
    SKIP_NONE,
    SKIP_START,  // T + 2,400 ns
    SKIP_JUMP,   // T(m)
    SKIP_NOW     // T, at the reload after a commit
  } skip_limit_e;

  // PER-STREAM STATE
  kind_e kind_r[TX_STREAMS];
  kind_e kind_nxt[TX_STREAMS];
  key_state_e state_r[TX_STREAMS];
  key_state_e state_nxt[TX_STREAMS];
  skip_limit_e skip_limit_r[TX_STREAMS];
  skip_limit_e skip_limit_nxt[TX_STREAMS];
  logic [TX_STREAMS-1:0] jump_pending_r;  // regenerate with the skip of a SET or STEP
  logic [TX_STREAMS-1:0] jump_pending_nxt;
  logic [TX_STREAMS-1:0] busy_r;  // an operation is in the pipeline or the divider
  logic [TX_STREAMS-1:0] busy_nxt;
  logic [TX_STREAMS-1:0] void_r;  // the operation in flight is out of date
  logic [TX_STREAMS-1:0] void_nxt;
  logic [TX_STREAMS-1:0] taken_r;  // picked for generation
  logic [TX_STREAMS-1:0] taken_nxt;
  logic [TX_STREAMS-1:0] used_r;  // a key was released or skipped since the start
  logic [TX_STREAMS-1:0] used_nxt;
  logic [TX_STREAMS-1:0] count_clear_r;  // skip count reads 0
  logic [TX_STREAMS-1:0] count_clear_nxt;
  logic [TX_STREAMS-1:0] cfg_absolute_r;
  logic [TX_STREAMS-1:0] cfg_timed_r;
  tod_t tkey_r[TX_STREAMS];  // key of the next frame
  tod_t tkey_nxt[TX_STREAMS];
  logic flush_r;

  // SKIP LIMITS
  tod_t start_limit_r;  // T + 2,400 ns
  tod_t now_limit_r;
  tod_t jump_limit_r;  // T(m)
  logic [NS_W-1:0] limit_ns_r;
  logic [NS_W+1:0] limit_wrap_r;
  logic [SEC_W-1:0] limit_sec_r;
  logic [FRAC_W-1:0] limit_frac_r;

  always_ff @(posedge i_clk) begin
    limit_sec_r <= i_tod.sec;
    limit_frac_r <= i_tod.frac;
    limit_ns_r <= i_tod.ns + START_SKIP_NS;
    limit_wrap_r <= {2'b00, i_tod.ns} + (NS_W + 2)'(START_SKIP_NS) - {2'b00, NS_PER_SEC};
    start_limit_r.frac <= limit_frac_r;
    if (!limit_wrap_r[NS_W+1]) begin
      start_limit_r.ns  <= limit_wrap_r[NS_W-1:0];
      start_limit_r.sec <= limit_sec_r + 1'b1;
    end else begin
      start_limit_r.ns  <= limit_ns_r;
      start_limit_r.sec <= limit_sec_r;
    end
    now_limit_r <= i_tod;
    if (i_jump) begin
      jump_limit_r <= i_tod;
    end
  end

  // CONFIGURATION CACHE
  logic                        issue;
  logic [        TX_SID_W-1:0] issue_stream;
  logic [$bits(abs_cfg_t)-1:0] cfg_rdata;

  vt_ram_1r1w #(
      .WIDTH($bits(abs_cfg_t)),
      .DEPTH(TX_STREAMS)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_cfg_write),
      .i_waddr(i_cfg_stream),
      .i_wdata(i_cfg),
      .i_re   (issue),
      .i_raddr(issue_stream),
      .o_rdata(cfg_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_absolute_r <= '0;
      cfg_timed_r    <= '0;
    end else if (i_cfg_write) begin
      cfg_absolute_r[i_cfg_stream] <= i_cfg.absolute;
      cfg_timed_r[i_cfg_stream]    <= i_cfg.start_at;
    end
  end

  assign o_cfg_absolute = cfg_absolute_r;
  assign o_cfg_timed    = cfg_timed_r;

  // COMMITTED KEYS
  // The last key released or skipped, read for the refresh one cycle ahead of
  // its row. A write to the row read in the same cycle is forwarded.
  logic                com_we;
  logic [TX_SID_W-1:0] com_waddr;
  tod_t                com_wdata;
  logic [   TOD_W-1:0] com_rdata;
  logic                com_fwd_r;
  tod_t                com_fwd_r_data;
  tod_t                com_read;
  tod_t                regen_com_r;

  vt_ram_1r1w #(
      .WIDTH(TOD_W),
      .DEPTH(TX_STREAMS)
  ) u_com_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (com_we),
      .i_waddr(com_waddr),
      .i_wdata(com_wdata),
      .i_re   (i_com_read_valid),
      .i_raddr(i_com_read_stream),
      .o_rdata(com_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      com_fwd_r <= 1'b0;
    end else begin
      com_fwd_r <= com_we && (com_waddr == i_com_read_stream);
    end
    com_fwd_r_data <= com_wdata;
  end

  assign com_read = com_fwd_r ? com_fwd_r_data : tod_t'(com_rdata);

  // The refresh row arrives one cycle before its regeneration.
  always_ff @(posedge i_clk) begin
    regen_com_r <= com_read;
  end

  // OPERATION PICK
  // The lowest stream with work of each group of 16 is registered, then the
  // groups take turns, starting after the last one served. A winner that has
  // since gone busy is passed over.
  logic [ TX_STREAMS-1:0] want;
  logic [     GROUPS-1:0] group_any_r;
  logic [   MEMBER_W-1:0] group_member_r                [GROUPS];
  logic [     GROUPS-1:0] group_take;
  logic [   TX_SID_W-1:0] group_stream                  [GROUPS];
  logic                   divider_free;
  logic [GROUP_IDX_W-1:0] turn_r;  // group served first
  logic [GROUP_IDX_W-1:0] issue_group;

  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      want[s] = i_running[s] && !busy_r[s] && !flush_r &&
          ((state_r[s] == KEY_INIT) || (state_r[s] == KEY_ADVANCE) ||
           (state_r[s] == KEY_CONVERT) || (state_r[s] == KEY_RETRY) ||
           ((state_r[s] == KEY_SKIP) && divider_free));
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_stream[group] = {TX_SID_W'(group) << MEMBER_W} | TX_SID_W'(group_member_r[group]);
      group_take[group]   = group_any_r[group] && want[group_stream[group]];
    end
    issue = 1'b0;
    issue_group = '0;
    for (int offset = GROUPS - 1; offset >= 0; offset--) begin
      if (group_take[GROUP_IDX_W'(turn_r+GROUP_IDX_W'(offset))]) begin
        issue = 1'b1;
        issue_group = GROUP_IDX_W'(turn_r + GROUP_IDX_W'(offset));
      end
    end
    issue_stream = group_stream[issue_group];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
    end else if (issue) begin
      turn_r <= issue_group + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_any_r <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_any_r[group] <= 1'b0;
        for (int member = GROUP_W - 1; member >= 0; member--) begin
          if (want[group*GROUP_W+member]) begin
            group_any_r[group] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_member_r[group] <= '0;
      for (int member = GROUP_W - 1; member >= 0; member--) begin
        if (want[group*GROUP_W+member]) begin
          group_member_r[group] <= MEMBER_W'(member);
        end
      end
    end
  end

  // KEY PIPELINE
  // Stage 0 holds the pick, stage 1 reads the stream, stage 2 forms the sum,
  // stage 3 picks the new key, stage 4 compares it with STOP and the skip
  // limit, and stage 5 sends it to the converter, the divider or back to the
  // stream.
  logic                s0_valid_r;
  logic [TX_SID_W-1:0] s0_stream_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= issue;
    end
    s0_stream_r <= issue_stream;
  end

  logic                       s1_valid_r;
  logic        [TX_SID_W-1:0] s1_stream_r;
  key_state_e                 s1_op_r;
  tod_t                       s1_tkey_r;
  skip_limit_e                s1_limit_r;
  kind_e                      s1_kind_r;
  abs_cfg_t                   s1_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
    s1_stream_r <= s0_stream_r;
    s1_op_r     <= state_r[s0_stream_r];
    s1_tkey_r   <= tkey_r[s0_stream_r];
    s1_limit_r  <= skip_limit_r[s0_stream_r];
    s1_kind_r   <= kind_r[s0_stream_r];
    s1_cfg_r    <= abs_cfg_t'(cfg_rdata);
  end

  logic                       s2_valid_r;
  logic        [TX_SID_W-1:0] s2_stream_r;
  key_state_e                 s2_op_r;
  tod_t                       s2_tkey_r;
  skip_limit_e                s2_limit_r;
  kind_e                      s2_kind_r;
  abs_cfg_t                   s2_cfg_r;
  tod_sum_t                   s2_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
    s2_stream_r <= s1_stream_r;
    s2_op_r     <= s1_op_r;
    s2_tkey_r   <= s1_tkey_r;
    s2_limit_r  <= s1_limit_r;
    s2_kind_r   <= s1_kind_r;
    s2_cfg_r    <= s1_cfg_r;
    s2_sum_r    <= tod_sum_terms(s1_tkey_r, s1_cfg_r.period);
  end

  wire                        unused_s2_mode = s2_cfg_r.absolute ^ s2_cfg_r.start_at;

  logic                       s3_valid_r;
  logic        [TX_SID_W-1:0] s3_stream_r;
  key_state_e                 s3_op_r;
  tod_t                       s3_key_r;
  skip_limit_e                s3_limit_r;
  kind_e                      s3_kind_r;
  tod_t                       s3_period_r;
  tod_t                       s3_stop_r;
  logic                       s3_stop_at_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
    s3_stream_r  <= s2_stream_r;
    s3_op_r      <= s2_op_r;
    s3_limit_r   <= s2_limit_r;
    s3_kind_r    <= s2_kind_r;
    s3_period_r  <= s2_cfg_r.period;
    s3_stop_r    <= s2_cfg_r.stop;
    s3_stop_at_r <= s2_cfg_r.stop_at;
    case (s2_op_r)
      KEY_INIT:    s3_key_r <= s2_cfg_r.start;
      KEY_ADVANCE: s3_key_r <= tod_sum_pick(s2_sum_r);
      default:     s3_key_r <= s2_tkey_r;
    endcase
  end

  logic                      s4_valid_r;
  logic       [TX_SID_W-1:0] s4_stream_r;
  key_state_e                s4_op_r;
  tod_t                      s4_key_r;
  tod_t                      s4_limit_r;
  tod_t                      s4_period_r;
  kind_e                     s4_kind_r;
  logic                      s4_stop_r;
  logic                      s4_skip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
    s4_stream_r <= s3_stream_r;
    s4_op_r     <= s3_op_r;
    s4_key_r    <= s3_key_r;
    s4_kind_r   <= s3_kind_r;
    s4_period_r <= s3_period_r;
    case (s3_limit_r)
      SKIP_JUMP: s4_limit_r <= jump_limit_r;
      SKIP_NOW:  s4_limit_r <= now_limit_r;
      default:   s4_limit_r <= start_limit_r;
    endcase
    s4_stop_r <= (s3_kind_r == KIND_ABSOLUTE) && s3_stop_at_r && !tod_earlier(s3_key_r, s3_stop_r);
    case (s3_limit_r)
      SKIP_START: s4_skip_r <= tod_earlier(s3_key_r, start_limit_r);
      SKIP_JUMP:  s4_skip_r <= tod_earlier(s3_key_r, jump_limit_r);
      SKIP_NOW:   s4_skip_r <= tod_earlier(s3_key_r, now_limit_r);
      default:    s4_skip_r <= 1'b0;
    endcase
  end

  // Stage 5 decisions
  logic s5_timed;
  logic s5_stop;
  logic s5_skip;
  logic s5_convert;
  logic div_start;
  logic div_idle;

  always_comb begin
    s5_timed   = s4_valid_r && (s4_kind_r == KIND_TIMED);
    s5_stop    = s4_valid_r && !s5_timed && s4_stop_r;
    s5_skip    = s4_valid_r && !s5_timed && !s4_stop_r && s4_skip_r;
    s5_convert = s4_valid_r && !s5_timed && !s4_stop_r && !s4_skip_r && !void_r[s4_stream_r];
    div_start  = s5_skip && div_idle && !void_r[s4_stream_r];
  end

  // A skip operation is only issued while the divider is free and no other
  // skip is on its way to it.
  logic skip_in_flight;

  assign skip_in_flight = (s0_valid_r && (state_r[s0_stream_r] == KEY_SKIP)) ||
      (s1_valid_r && (s1_op_r == KEY_SKIP)) ||
      (s2_valid_r && (s2_op_r == KEY_SKIP)) || (s3_valid_r && (s3_op_r == KEY_SKIP)) ||
      (s4_valid_r && (s4_op_r == KEY_SKIP));
  assign divider_free = div_idle && !skip_in_flight;

  // CONVERTER
  // A slew that speeds the time of day up is taken into the increment and a
  // slowing one is left out, so the predicted column is never late.
  logic   [INC_NS_W+FRAC_W-1:0] fast_inc_r;
  logic                         conv_valid;
  logic                         conv_flag;
  logic   [       TX_SID_W-1:0] conv_stream;
  logic                         conv_near;
  stime_t                       conv_key;

  wire                          unused_conv_flag = conv_flag;

  always_ff @(posedge i_clk) begin
    fast_inc_r <= {i_inc_ns, i_inc_frac} +
        ((i_slew_active && !i_slew_frac[FRAC_W-1]) ? (INC_NS_W + FRAC_W)'(i_slew_frac) : '0);
  end

  vt_sched_tconv u_conv (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (s5_convert),
      .i_row        (s4_stream_r),
      .i_flag       (1'b0),
      .i_target     (s4_key_r),
      .i_now        (i_tod),
      .i_stime      (i_stime),
      .i_inc_ns     (fast_inc_r[INC_NS_W+FRAC_W-1:FRAC_W]),
      .i_inc_frac   (fast_inc_r[FRAC_W-1:0]),
      .i_slew_active(1'b0),
      .i_slew_frac  ('0),
      .o_valid      (conv_valid),
      .o_row        (conv_stream),
      .o_flag       (conv_flag),
      .o_near       (conv_near),
      .o_key        (conv_key)
  );

  // PLACEMENT
  logic                  place_valid_r;
  logic   [TX_SID_W-1:0] place_stream_r;
  logic                  place_near_r;
  stime_t                place_column_r;  // one column before the predicted one

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= 1'b0;
    end else begin
      place_valid_r <= conv_valid;
    end
    place_stream_r <= conv_stream;
    place_near_r   <= conv_near;
    place_column_r <= conv_key - COLUMN;
  end

  // A frame whose column is before a frame already released goes right
  // behind it. The release holds in the cycle of the placement, so that the
  // last released key cannot move past the key being placed.
  assign o_placing = place_valid_r && place_near_r;

  always_comb begin
    o_place_stream = place_stream_r;
    o_place_key = (i_last_valid && key_earlier(place_column_r, i_last_key)) ? i_last_key :
        place_column_r;
    o_place = place_valid_r && place_near_r && !void_r[place_stream_r] &&
        ((state_r[place_stream_r] == KEY_CONVERT) || (state_r[place_stream_r] == KEY_RETRY));
  end

  // DIVIDER
  logic                div_valid;
  logic [TX_SID_W-1:0] div_stream;
  tod_t                div_last;
  logic [  SKIP_W-1:0] div_count;
  logic                div_ack;

  vt_sched_abs_div u_div (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (div_start),
      .i_stream(s4_stream_r),
      .i_first (s4_key_r),
      .i_period(s4_period_r),
      .i_limit (s4_limit_r),
      .o_idle  (div_idle),
      .o_valid (div_valid),
      .o_stream(div_stream),
      .o_last  (div_last),
      .o_count (div_count),
      .i_ack   (div_ack)
  );

  // SKIP COUNT
  // The divider's result adds to the count in two cycles, read then write,
  // and then writes the committed key in the first cycle the release leaves
  // free. The host view reads the selected stream in every other cycle.
  typedef enum logic [1:0] {
    APPLY_IDLE,
    APPLY_READ,
    APPLY_WRITE,
    APPLY_KEY
  } apply_e;

  apply_e                apply_r;
  logic                  apply_live_r;  // the count was written, so the key must follow
  logic                  count_we;
  logic   [  SKIP_W-1:0] count_wdata;
  logic                  count_re;
  logic   [TX_SID_W-1:0] count_raddr;
  logic   [  SKIP_W-1:0] count_rdata;
  logic                  host_read_r;
  logic   [TX_SID_W-1:0] host_sel_r;
  logic   [  SKIP_W-1:0] skip_count_r;
  logic                  div_apply;

  assign count_re    = i_rst_n;
  assign count_raddr = (apply_r == APPLY_READ) ? div_stream : i_skip_sel;

  vt_ram_1r1w #(
      .WIDTH(SKIP_W),
      .DEPTH(TX_STREAMS)
  ) u_count_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (count_we),
      .i_waddr(div_stream),
      .i_wdata(count_wdata),
      .i_re   (count_re),
      .i_raddr(count_raddr),
      .o_rdata(count_rdata)
  );

  always_comb begin
    count_we = i_rst_n && (apply_r == APPLY_WRITE) && !void_r[div_stream];
    count_wdata = (count_clear_r[div_stream] ? '0 : count_rdata) + div_count;
    div_apply = count_we;
    div_ack = (apply_r == APPLY_KEY) && !(i_rel_valid && i_rel_absolute);
    com_we      = i_rst_n &&
        ((i_rel_valid && i_rel_absolute) || ((apply_r == APPLY_KEY) && apply_live_r));
    com_waddr = (i_rel_valid && i_rel_absolute) ? i_rel_stream : div_stream;
    com_wdata = (i_rel_valid && i_rel_absolute) ? i_rel_tod_key : div_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r     <= APPLY_IDLE;
      host_read_r <= 1'b0;
    end else begin
      host_read_r <= (apply_r != APPLY_READ);
      case (apply_r)
        APPLY_IDLE:  if (div_valid) apply_r <= APPLY_READ;
        APPLY_READ:  apply_r <= APPLY_WRITE;
        APPLY_WRITE: apply_r <= APPLY_KEY;
        default:     if (div_ack) apply_r <= APPLY_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    host_sel_r <= i_skip_sel;
    if (apply_r == APPLY_WRITE) begin
      apply_live_r <= count_we;
    end
    if (!i_rst_n) begin
      skip_count_r <= '0;
    end else if (host_read_r) begin
      skip_count_r <= count_clear_r[host_sel_r] ? '0 : count_rdata;
    end
  end

  assign o_skip_count = skip_count_r;

  // STATE UPDATE
  // Operation results first, then generator and scan events, then commands,
  // commits and SET or STEP, which win in that order.
  logic [TX_SID_W-1:0] scan_r;
  logic                scan_even_r;

  always_comb begin
    kind_nxt         = kind_r;
    state_nxt        = state_r;
    skip_limit_nxt   = skip_limit_r;
    jump_pending_nxt = jump_pending_r;
    busy_nxt         = busy_r;
    void_nxt         = void_r;
    taken_nxt        = taken_r;
    used_nxt         = used_r;
    count_clear_nxt  = count_clear_r;
    tkey_nxt         = tkey_r;

    if (issue) begin
      busy_nxt[issue_stream] = 1'b1;
      void_nxt[issue_stream] = 1'b0;
    end

    // Stage 4 writes the new key, stage 5 decides
    if (s4_valid_r && !void_r[s4_stream_r]) begin
      tkey_nxt[s4_stream_r] = s4_key_r;
    end
    if (s4_valid_r && !div_start && !s5_convert) begin
      busy_nxt[s4_stream_r] = 1'b0;
    end
    if (s4_valid_r && !void_r[s4_stream_r]) begin
      if (s5_timed) begin
        state_nxt[s4_stream_r] = KEY_LOADED;
      end else if (s5_stop) begin
        state_nxt[s4_stream_r] = KEY_DONE;
      end else if (s5_skip) begin
        state_nxt[s4_stream_r] = KEY_SKIP;
      end else begin
        state_nxt[s4_stream_r]    = (s4_op_r == KEY_RETRY) ? KEY_RETRY : KEY_CONVERT;
        skip_limit_nxt[s4_stream_r] = SKIP_NONE;
      end
      if (s5_stop) begin
        jump_pending_nxt[s4_stream_r] = 1'b0;
      end
    end

    if (place_valid_r) begin
      busy_nxt[place_stream_r] = 1'b0;
      if (!void_r[place_stream_r] &&
          ((state_r[place_stream_r] == KEY_CONVERT) || (state_r[place_stream_r] == KEY_RETRY))) begin
        state_nxt[place_stream_r]        = place_near_r ? KEY_READY : KEY_FAR;
        jump_pending_nxt[place_stream_r] = 1'b0;
      end
    end

    if (div_apply) begin
      tkey_nxt[div_stream]        = div_last;
      state_nxt[div_stream]       = KEY_ADVANCE;
      skip_limit_nxt[div_stream]  = SKIP_NONE;
      used_nxt[div_stream]        = 1'b1;
      count_clear_nxt[div_stream] = 1'b0;
    end
    if (div_ack) begin
      busy_nxt[div_stream] = 1'b0;
    end

    // Far keys are tried again every 512 cycles, which leaves the pick free
    // for half of the cycles at least.
    if (scan_even_r && (state_r[scan_r] == KEY_FAR) && !busy_r[scan_r]) begin
      state_nxt[scan_r] = KEY_RETRY;
    end

    if (i_take) begin
      taken_nxt[i_take_stream] = 1'b1;
    end
    if (i_gen) begin
      taken_nxt[i_gen_stream] = 1'b0;
      if (kind_r[i_gen_stream] == KIND_ABSOLUTE) begin
        state_nxt[i_gen_stream] = KEY_ADVANCE;
      end
    end

    if (i_rel_valid && i_rel_absolute) begin
      used_nxt[i_rel_stream] = 1'b1;
    end

    if (i_regen) begin
      if (kind_r[i_regen_stream] == KIND_ABSOLUTE) begin
        if (used_r[i_regen_stream]) begin
          tkey_nxt[i_regen_stream]  = regen_com_r;
          state_nxt[i_regen_stream] = KEY_ADVANCE;
        end else begin
          state_nxt[i_regen_stream] = KEY_INIT;
        end
        if (jump_pending_r[i_regen_stream]) begin
          skip_limit_nxt[i_regen_stream] = SKIP_JUMP;
        end else begin
          skip_limit_nxt[i_regen_stream] = used_r[i_regen_stream] ? SKIP_NOW : SKIP_START;
        end
      end else if (kind_r[i_regen_stream] == KIND_TIMED) begin
        // A placed frame 0 keeps the START it was placed for.
        state_nxt[i_regen_stream] = (i_regen_fresh && !i_regen_placed) ? KEY_INIT : KEY_LOADED;
      end
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_start[s]) begin
        if (i_start_absolute[s]) begin
          kind_nxt[s] = KIND_ABSOLUTE;
        end else if (i_start_timed[s]) begin
          kind_nxt[s] = KIND_TIMED;
        end else begin
          kind_nxt[s] = KIND_NONE;
        end
        state_nxt[s]        = (i_start_absolute[s] || i_start_timed[s]) ? KEY_INIT : KEY_IDLE;
        skip_limit_nxt[s]   = SKIP_START;
        jump_pending_nxt[s] = 1'b0;
        void_nxt[s]         = busy_r[s];
        taken_nxt[s]        = 1'b0;
        used_nxt[s]         = 1'b0;
        count_clear_nxt[s]  = 1'b1;
      end
    end

    for (int s = 0; s < TX_STREAMS; s++) begin
      if (i_commit && (kind_r[s] != KIND_NONE)) begin
        state_nxt[s] = KEY_WAIT;
        void_nxt[s]  = busy_r[s];
        taken_nxt[s] = 1'b0;
      end
      if ((i_flush || i_jump) && (kind_r[s] == KIND_ABSOLUTE)) begin
        state_nxt[s] = KEY_WAIT;
        void_nxt[s]  = busy_r[s];
        taken_nxt[s] = 1'b0;
        if (i_jump && i_running[s]) begin
          jump_pending_nxt[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < TX_STREAMS; s++) begin
        kind_r[s]       <= KIND_NONE;
        state_r[s]      <= KEY_IDLE;
        skip_limit_r[s] <= SKIP_NONE;
      end
      jump_pending_r <= '0;
      busy_r         <= '0;
      void_r         <= '0;
      taken_r        <= '0;
      used_r         <= '0;
      count_clear_r  <= '1;
      scan_r         <= '0;
      scan_even_r    <= 1'b0;
      flush_r        <= 1'b0;
    end else begin
      kind_r         <= kind_nxt;
      state_r        <= state_nxt;
      skip_limit_r   <= skip_limit_nxt;
      jump_pending_r <= jump_pending_nxt;
      busy_r         <= busy_nxt;
      void_r         <= void_nxt;
      taken_r        <= taken_nxt;
      used_r         <= used_nxt;
      count_clear_r  <= count_clear_nxt;
      scan_even_r    <= !scan_even_r;
      if (scan_even_r) begin
        scan_r <= scan_r + 1'b1;
      end
      flush_r <= i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    tkey_r <= tkey_nxt;
  end

  // OUTPUTS
  always_comb begin
    for (int s = 0; s < TX_STREAMS; s++) begin
      o_absolute[s] = (kind_r[s] == KIND_ABSOLUTE);
      o_timed[s] = (kind_r[s] == KIND_TIMED);
      // While its next key is being worked out, a stream bounds it by its last
      // released key, except after a SET or STEP, when the keys may have
      // moved anywhere. A far key needs no bound.
      o_block_none[s] = (kind_r[s] == KIND_ABSOLUTE) &&
          ((state_r[s] == KEY_FAR) || (state_r[s] == KEY_RETRY) || (state_r[s] == KEY_DONE) ||
           (state_r[s] == KEY_IDLE) || flush_r || jump_pending_r[s]);
      o_block_com[s] = (kind_r[s] == KIND_ABSOLUTE) && !o_block_none[s] &&
          (state_r[s] != KEY_READY);
      o_done[s] = (kind_r[s] == KIND_ABSOLUTE) && (state_r[s] == KEY_DONE);
      case (kind_r[s])
        KIND_ABSOLUTE: o_gen_ok[s] = (state_r[s] == KEY_READY) && !taken_r[s];
        KIND_TIMED:    o_gen_ok[s] = (state_r[s] == KEY_LOADED);
        default:       o_gen_ok[s] = 1'b1;
      endcase
    end
  end

  assign o_read_tkey = tkey_r[i_read_stream];

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !busy_r[issue_stream])
  else $error("vt_sched_abs: operation on a busy stream");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_valid |-> busy_r[div_stream])
  else $error("vt_sched_abs: divider result for an idle stream");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && (kind_r[i_take_stream] == KIND_ABSOLUTE) |-> (state_r[i_take_stream] == KEY_READY))
  else $error("vt_sched_abs: absolute-time stream picked without a key");
`endif

endmodule
