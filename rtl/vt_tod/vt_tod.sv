// Time of day, schedule time and the column time views.
module vt_tod
  import vt_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_pps,
    input  tod_ctrl_t  i_ctrl,
    output tod_stat_t  o_stat,
    output stime_t     o_stime,
    output ts_t        o_tx_col_ts[COL_N],
    output rx_ts_t     o_rx_col_ts[COL_N],
    output logic       o_sec_tick,
    output gate_time_t o_gate_time,
    // SET and STEP: a command applies in the first cycle f in which it waits,
    // no STEP is being added to it, and i_jump_go is high. o_jump is high in
    // cycle m = f + 14, the first cycle whose o_stat.now, transmit column stamps
    // (of the word at the port in m) and receive stamps are on the new base.
    // The gate view is on it from cycle m - TX_GATE_LEAD. o_stime never
    // changes. o_stat.jump_wait is high from the cycle after the command
    // until m - 1.
    input  logic       i_jump_go,
    output logic       o_jump
);

  // PIPELINE OFFSETS
  // The master counter runs MASTER_LEAD cycles ahead of T. It feeds the gate
  // view, from which the transmit stamps are rounded, and the normalize
  // stage, which feeds the host view, receive adders and PPS capture through
  // one delay line.
  localparam int COL_STAGES = 3;  // vt_tod_col latency
  localparam int STAMP_STAGES = 2;  // gate view to transmit stamps
  localparam int MASTER_LEAD = TX_STAMP_LEAD + STAMP_STAGES + 1;
  localparam int HOST_DEPTH = MASTER_LEAD - 1;
  localparam int RX_DEPTH = MASTER_LEAD - 1 - COL_STAGES + RX_STAMP_LAG;
  localparam int PPS_DEPTH = HOST_DEPTH + PPS_SYNC_LAG - 1;
  localparam int LINE_DEPTH = (PPS_DEPTH > RX_DEPTH) ? PPS_DEPTH : RX_DEPTH;

  // INCREMENT FORMAT
  localparam int INC_W = INC_NS_W + FRAC_W;
  localparam int ADDEND_W = INC_W + 1;  // increment with slew, one more ns bit
  localparam int QUARTER_W = ADDEND_W - 2;
  localparam logic [INC_W-1:0] INC_DEFAULT = {INC_NS_DEFAULT, INC_FRAC_DEFAULT};
  localparam logic [ADDEND_W-1:0] ADDEND_DEFAULT = ADDEND_W'(INC_DEFAULT);
  localparam logic [QUARTER_W-1:0] QUARTER_DEFAULT = QUARTER_W'(ADDEND_DEFAULT >> 2);
  localparam logic [NS_W:0] NS_WRAP = {1'b0, NS_PER_SEC};
  localparam logic [NS_W:0] NEG_NS_WRAP = -NS_WRAP;
  localparam int STIME_STEP = WORD_BYTES;

  if (TX_STAMP_LEAD + STAMP_STAGES != TX_GATE_LEAD) begin : g_gate_lead
    $error("vt_tod: the gate view does not match TX_GATE_LEAD");
  end

  typedef struct packed {
    tod_t                 time_;
    logic [QUARTER_W-1:0] quarter;
  } line_t;

  // Nanoseconds that the gate view adds to column k for a fraction carry c:
  // k whole-nanosecond quarters and c.
  localparam int QNS_W = QUARTER_W - FRAC_W;
  localparam int ADD_W = QNS_W + 3;

  typedef logic [COL_N-1:0][GATE_CARRY_N-1:0][ADD_W-1:0] gate_add_t;

  function automatic gate_add_t gate_adds(input logic [QNS_W-1:0] quarter_ns);
    gate_add_t adds;
    for (int col = 0; col < COL_N; col++) begin
      for (int carry = 0; carry < GATE_CARRY_N; carry++) begin
        adds[col][carry] = ADD_W'(col) * ADD_W'(quarter_ns) + ADD_W'(carry);
      end
    end
    return adds;
  endfunction

  // Time after a number of cycles at the reset increment, for the reset values
  // of the pipeline. None of them reaches one second.
  function automatic tod_t tod_at(input int cycles);
    logic [63:0] total;
    tod_t        value;
    total = (cycles > 0) ? 64'(cycles) * 64'(INC_DEFAULT) : 64'd0;
    value.sec = '0;
    value.ns = total[63:32];
    value.frac = total[31:0];
    return value;
  endfunction

  // COMMAND INPUT
  // The increment and the slew amount pass a register first, because their
  // sum is too long an add to follow the input budget. SLEW and increment
  // changes therefore act one cycle after SET and STEP would. The slewed
  // increment keeps the carry out of its fraction apart, and the adders of
  // the next stage take it as a carry in.
  localparam int INC_HI_W = ADDEND_W - FRAC_W + 1;  // nanoseconds and a sign

  logic                       jump_pend_r;  // a SET or STEP waits for i_jump_go
  logic                       jump_set_r;  // the waiting command is a SET
  logic                       jump_fire_r;
  logic                       jump_fire;
  logic        [   SEC_W-1:0] jump_sec_r;  // SET time or STEP amount
  logic        [    NS_W-1:0] jump_ns_r;
  logic                       jump_new;
  logic                       jump_merge;
  logic                       merge_r;  // a STEP to add to the waiting command
  logic        [   SEC_W-1:0] merge_sec_r;
  logic        [    NS_W-1:0] merge_ns_r;
  logic                       fold_r;  // its nanoseconds added, with and without the wrap
  logic        [   SEC_W-1:0] fold_sec_r;
  logic        [    NS_W-1:0] fold_ns_r;
  logic        [      NS_W:0] fold_wrapped_r;
  logic        [   INC_W-1:0] inc_r;
  logic                       slew_in_r;
  logic        [        31:0] slew_cycles_in_r;
  logic        [        31:0] slew_frac_r;  // latched by the SLEW command
  logic        [        31:0] slew_frac;
  logic        [    FRAC_W:0] slew_frac_sum;
  logic                       slew_cmd_r;
  logic        [        31:0] slew_cycles_r;
  logic        [ADDEND_W-1:0] addend_plain_r;
  logic        [  FRAC_W-1:0] slew_frac_sum_r;  // fraction of the slewed increment
  logic                       slew_carry_r;  // its carry, not yet in slew_ns_r
  logic signed [INC_HI_W-1:0] slew_ns_r;

  // The increment follows TOD_INC_* at all times, the slew amount only at a
  // SLEW command.
  assign slew_frac = i_ctrl.slew ? i_ctrl.slew_frac : slew_frac_r;
  assign slew_frac_sum = {1'b0, inc_r[FRAC_W-1:0]} + {1'b0, slew_frac_r};

  // A SET or STEP is held with its values until i_jump_go allows it. A later
  // SET replaces a waiting command, and a later STEP is added to it over the
  // next two cycles, so the result is that of both in write order whether or
  // not the first was allowed in between. A command that arrives in the cycle
  // of an apply waits on its own. Two applies are a cycle apart at least,
  // because the master counter cannot take two STEPs in consecutive cycles.
  assign jump_new = i_ctrl.set || i_ctrl.step;
  assign jump_merge = jump_new && !i_ctrl.set && jump_pend_r && !jump_fire;
  assign jump_fire = jump_pend_r && i_jump_go && !jump_fire_r && !merge_r && !fold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_pend_r <= 1'b0;
      jump_set_r  <= 1'b0;
      jump_fire_r <= 1'b0;
      jump_sec_r  <= '0;
      jump_ns_r   <= '0;
      merge_r     <= 1'b0;
      fold_r      <= 1'b0;
    end else begin
      jump_fire_r <= jump_fire;
      merge_r     <= jump_merge;
      fold_r      <= merge_r;
      if (jump_new && !jump_merge) begin
        jump_pend_r <= 1'b1;
        jump_set_r  <= i_ctrl.set;
        jump_sec_r  <= i_ctrl.set ? i_ctrl.set_sec : i_ctrl.step_sec;
        jump_ns_r   <= i_ctrl.set ? i_ctrl.set_ns : i_ctrl.step_ns;
      end else if (jump_fire) begin
        jump_pend_r <= 1'b0;
      end else if (fold_r) begin
        jump_sec_r <= jump_sec_r + fold_sec_r + SEC_W'(!fold_wrapped_r[NS_W]);
        jump_ns_r  <= fold_wrapped_r[NS_W] ? fold_ns_r : fold_wrapped_r[NS_W-1:0];
      end
    end
  end

  // Merge of a STEP: nanoseconds with their wrap, then the seconds
  always_ff @(posedge i_clk) begin
    if (jump_merge) begin
      merge_sec_r <= i_ctrl.step_sec;
      merge_ns_r  <= i_ctrl.step_ns;
    end
    if (merge_r) begin
      fold_sec_r     <= merge_sec_r;
      fold_ns_r      <= jump_ns_r + merge_ns_r;
      fold_wrapped_r <= {1'b0, jump_ns_r} + {1'b0, merge_ns_r} - NS_WRAP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r            <= INC_DEFAULT;
      slew_in_r        <= 1'b0;
      slew_cycles_in_r <= '0;
      slew_frac_r      <= '0;
      slew_cmd_r       <= 1'b0;
      slew_cycles_r    <= '0;
      addend_plain_r   <= ADDEND_DEFAULT;
      slew_frac_sum_r  <= INC_FRAC_DEFAULT;
      slew_carry_r     <= 1'b0;
      slew_ns_r        <= INC_HI_W'(INC_NS_DEFAULT);
    end else begin
      inc_r            <= {i_ctrl.inc_ns, i_ctrl.inc_frac};
      slew_in_r        <= i_ctrl.slew;
      slew_cycles_in_r <= i_ctrl.slew_cycles;
      slew_frac_r      <= slew_frac;
      slew_cmd_r       <= slew_in_r;
      slew_cycles_r    <= slew_cycles_in_r;
      addend_plain_r   <= ADDEND_W'(inc_r);
      slew_frac_sum_r  <= slew_frac_sum[FRAC_W-1:0];
      slew_carry_r     <= slew_frac_sum[FRAC_W];
      slew_ns_r        <= $signed({2'b00, inc_r[INC_W-1:FRAC_W]}) - INC_HI_W'(slew_frac_r[31]);
    end
  end

  // ADDEND
  // The slew count and the operands of the nanosecond adders are settled one
  // stage ahead, so the master loop holds one add and a select per field.
  // A SET in the same cycle as a STEP wins and the STEP is dropped.
  logic        [        31:0] slew_count_r;
  logic        [        31:0] slew_count_nxt;
  logic                       slew_active_r;
  logic                       slew_active_nxt;
  logic                       slew_ahead_r;  // slew_active_nxt of the next cycle
  logic                       slew_ahead_nxt;
  logic        [ADDEND_W-1:0] addend_r;
  logic        [ADDEND_W-1:0] addend_nxt;
  logic        [    NS_W-1:0] ns_op_r;  // added to ns
  logic        [    NS_W-1:0] ns_op_nxt;
  logic        [      NS_W:0] ns_op_wrap_r;  // added to ns when it wraps
  logic        [      NS_W:0] ns_op_wrap_nxt;
  logic        [   SEC_W-1:0] sec_op_r;
  logic        [   SEC_W-1:0] sec_op_nxt;
  logic                       load_r;
  logic        [   SEC_W-1:0] load_sec_r;
  logic        [    NS_W-1:0] load_ns_r;
  logic                       step_now;
  logic signed [INC_HI_W-1:0] slew_hi;
  logic        [    NS_W-1:0] base_ns;
  logic                       base_carry;
  logic        [    NS_W-1:0] step_op;
  gate_add_t                  gate_add_r;  // the gate view's nanosecond addends
  gate_add_t                  gate_add_nxt;

  // The slew state of the next cycle is settled a cycle early, so the
  // selects below come straight from a register.
  always_comb begin
    slew_count_nxt = slew_cmd_r ? slew_cycles_r : (slew_count_r != '0) ? slew_count_r - 1'b1 : '0;
    slew_active_nxt = slew_ahead_r;
    slew_ahead_nxt = slew_in_r ? (slew_cycles_in_r != '0) : (slew_count_nxt[31:1] != '0);

    slew_hi = slew_ns_r + INC_HI_W'(slew_carry_r);
    if (slew_active_nxt) begin
      addend_nxt = {slew_hi[INC_HI_W-2:0], slew_frac_sum_r};
      base_ns    = NS_W'(slew_ns_r[INC_HI_W-2:0]);
      base_carry = slew_carry_r;
    end else begin
      addend_nxt = addend_plain_r;
      base_ns    = NS_W'(addend_plain_r[ADDEND_W-1:FRAC_W]);
      base_carry = 1'b0;
    end

    step_now = jump_fire && !jump_set_r;
    step_op = step_now ? jump_ns_r : '0;
    ns_op_nxt = base_ns + step_op + NS_W'(base_carry);
    ns_op_wrap_nxt = {1'b0, base_ns} + {1'b0, step_op} + NEG_NS_WRAP + (NS_W + 1)'(base_carry);
    sec_op_nxt = step_now ? jump_sec_r : '0;
    gate_add_nxt = gate_adds(addend_nxt[ADDEND_W-1:FRAC_W+2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_count_r  <= '0;
      slew_active_r <= 1'b0;
      slew_ahead_r  <= 1'b0;
      addend_r      <= ADDEND_DEFAULT;
      ns_op_r       <= NS_W'(INC_NS_DEFAULT);
      ns_op_wrap_r  <= (NS_W + 1)'(INC_NS_DEFAULT) - NS_WRAP;
      gate_add_r    <= gate_adds(QUARTER_DEFAULT[QUARTER_W-1:FRAC_W]);
      sec_op_r      <= '0;
      load_r        <= 1'b0;
      load_sec_r    <= '0;
      load_ns_r     <= '0;
    end else begin
      slew_count_r  <= slew_count_nxt;
      slew_active_r <= slew_active_nxt;
      slew_ahead_r  <= slew_ahead_nxt;
      addend_r      <= addend_nxt;
      ns_op_r       <= ns_op_nxt;
      ns_op_wrap_r  <= ns_op_wrap_nxt;
      gate_add_r    <= gate_add_nxt;
      sec_op_r      <= sec_op_nxt;
      load_r        <= jump_fire && jump_set_r;
      load_sec_r    <= jump_sec_r;
      load_ns_r     <= jump_ns_r;
    end
  end

  // MASTER COUNTER
  // Carries are kept redundant to cut the loop: cy_r is a fraction carry not
  // yet added to ns_r, and wrap_r a nanosecond wrap not yet added to sec_r.
  // After a STEP, ns_r can hold up to 10^9 + 257 for one cycle.
  localparam tod_t MASTER_RESET = tod_at(MASTER_LEAD);

  logic [ SEC_W-1:0] sec_r;
  logic [ SEC_W-1:0] sec_nxt;
  logic              wrap_r;
  logic              wrap_nxt;
  logic [  NS_W-1:0] ns_r;
  logic [  NS_W-1:0] ns_nxt;
  logic              cy_r;
  logic              cy_nxt;
  logic [FRAC_W-1:0] frac_r;
  logic [FRAC_W-1:0] frac_nxt;
  logic [  NS_W-1:0] ns_plain;
  logic [    NS_W:0] ns_wrapped;

  always_comb begin
    {cy_nxt, frac_nxt} = {1'b0, frac_r} + {1'b0, addend_r[FRAC_W-1:0]};
    ns_plain = ns_r + ns_op_r + NS_W'(cy_r);
    ns_wrapped = {1'b0, ns_r} + ns_op_wrap_r + (NS_W + 1)'(cy_r);
    wrap_nxt = !ns_wrapped[NS_W];
    ns_nxt = wrap_nxt ? ns_wrapped[NS_W-1:0] : ns_plain;
    sec_nxt = sec_r + sec_op_r + SEC_W'(wrap_r);

    if (load_r) begin
      sec_nxt  = load_sec_r;
      wrap_nxt = 1'b0;
      ns_nxt   = load_ns_r;
      cy_nxt   = 1'b0;
      frac_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sec_r  <= MASTER_RESET.sec;
      wrap_r <= 1'b0;
      ns_r   <= MASTER_RESET.ns;
      cy_r   <= 1'b0;
      frac_r <= MASTER_RESET.frac;
    end else begin
      sec_r  <= sec_nxt;
      wrap_r <= wrap_nxt;
      ns_r   <= ns_nxt;
      cy_r   <= cy_nxt;
      frac_r <= frac_nxt;
    end
  end

  // GATE VIEW
  // The launch gate compares one cycle before its decision, against the word
  // TX_GATE_LEAD cycles ahead, which is the master value of the previous
  // cycle. Its columns are formed straight from the master registers and left
  // unnormalized, because no stage is left for the nanosecond wrap. Each
  // nanosecond sum is made for every fraction carry beside the fraction sum,
  // so no carry runs from the fraction into the nanoseconds.
  function automatic gate_time_t gate_view(
      input logic [SEC_W-1:0] sec, input logic [NS_W-1:0] ns, input logic carry_in,
      input logic [FRAC_W-1:0] frac, input logic [FRAC_W-1:0] quarter_frac, input gate_add_t adds);
    gate_time_t              view;
    logic       [FRAC_W+1:0] frac_sum;

    view.sec = sec;
    view.sec_next = sec + 1'b1;
    for (int col = 0; col < COL_N; col++) begin
      frac_sum = {2'b00, frac};
      if (col[0]) begin
        frac_sum = frac_sum + {2'b00, quarter_frac};
      end
      if (col[1]) begin
        frac_sum = frac_sum + {1'b0, quarter_frac, 1'b0};
      end
      view.col[col].frac  = frac_sum[FRAC_W-1:0];
      view.col[col].carry = frac_sum[FRAC_W+1:FRAC_W];
      for (int carry = 0; carry < GATE_CARRY_N; carry++) begin
        view.col[col].ns[carry] = {1'b0, ns} + (NS_W + 1)'(adds[col][carry]) +
            (NS_W + 1)'(carry_in);
      end
    end
    return view;
  endfunction

  gate_time_t gate_r;
  gate_time_t gate_nxt;
  tod_t       gate_reset;

  assign gate_reset = tod_at(MASTER_LEAD - 1);
  assign gate_nxt = gate_view(
      sec_r + SEC_W'(wrap_r), ns_r, cy_r, frac_r, addend_r[FRAC_W+1:2], gate_add_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_r <= gate_view(
          gate_reset.sec,
          gate_reset.ns,
          1'b0,
          gate_reset.frac,
          QUARTER_DEFAULT[FRAC_W-1:0],
          gate_adds(
              QUARTER_DEFAULT[QUARTER_W-1:FRAC_W])
      );
    end else begin
      gate_r <= gate_nxt;
    end
  end

  assign o_gate_time = gate_r;

  // TRANSMIT STAMPS
  // Each column of the gate view is rounded to the nanosecond and then
  // normalized. A column stays below 2 * 10^9 ns in the seconds of column 0,
  // so one subtraction of 10^9 is enough.
  logic [SEC_W-1:0] stamp_sec_r;
  logic [SEC_W-1:0] stamp_sec_next_r;
  logic [   NS_W:0] stamp_ns_r       [COL_N];
  logic [   NS_W:0] stamp_wrapped    [COL_N];
  ts_t              tx_stamp_r       [COL_N];

  always_ff @(posedge i_clk) begin
    stamp_sec_r      <= gate_r.sec;
    stamp_sec_next_r <= gate_r.sec_next;
    for (int col = 0; col < COL_N; col++) begin
      stamp_ns_r[col] <= gate_r.col[col].ns[gate_r.col[col].carry] +
          (NS_W + 1)'(gate_r.col[col].frac[FRAC_W-1]);
    end
  end

  always_comb begin
    for (int col = 0; col < COL_N; col++) begin
      stamp_wrapped[col] = stamp_ns_r[col] - NS_WRAP;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < COL_N; col++) begin
      if (stamp_wrapped[col][NS_W]) begin
        tx_stamp_r[col].sec <= stamp_sec_r;
        tx_stamp_r[col].ns  <= stamp_ns_r[col][NS_W-1:0];
      end else begin
        tx_stamp_r[col].sec <= stamp_sec_next_r;
        tx_stamp_r[col].ns  <= stamp_wrapped[col][NS_W-1:0];
      end
    end
  end

  assign o_tx_col_ts = tx_stamp_r;

  // NORMALIZE
  logic  [SEC_W-1:0] norm_sec_base;
  logic  [SEC_W-1:0] norm_sec_over;
  logic  [ NS_W-1:0] norm_ns_plain;
  logic  [   NS_W:0] norm_ns_wrapped;
  line_t             norm_r;
  line_t             norm_nxt;

  always_comb begin
    norm_sec_base = sec_r + SEC_W'(wrap_r);
    norm_sec_over = sec_r + SEC_W'(wrap_r) + 1'b1;
    norm_ns_plain = ns_r + NS_W'(cy_r);
    norm_ns_wrapped = {1'b0, ns_r} + (NS_W + 1)'(cy_r) - NS_WRAP;

    norm_nxt.time_.frac = frac_r;
    norm_nxt.quarter = QUARTER_W'(addend_r >> 2);
    if (norm_ns_wrapped[NS_W]) begin
      norm_nxt.time_.sec = norm_sec_base;
      norm_nxt.time_.ns  = norm_ns_plain;
    end else begin
      norm_nxt.time_.sec = norm_sec_over;
      norm_nxt.time_.ns  = norm_ns_wrapped[NS_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_r <= '{time_: tod_at(MASTER_LEAD - 1), quarter: QUARTER_DEFAULT};
    end else begin
      norm_r <= norm_nxt;
    end
  end

  // DELAY LINE
  // Entry j holds the normalized time of j cycles ago, so entry HOST_DEPTH is
  // T of the current cycle. Reset values continue the reset time backwards.
  line_t line_r[1:LINE_DEPTH];

  always_ff @(posedge i_clk) begin
    for (int depth = 1; depth <= LINE_DEPTH; depth++) begin
      if (!i_rst_n) begin
        line_r[depth] <= '{time_: tod_at(MASTER_LEAD - 1 - depth), quarter: QUARTER_DEFAULT};
      end else begin
        line_r[depth] <= (depth == 1) ? norm_r : line_r[depth-1];
      end
    end
  end

  // RECEIVE COLUMN VIEWS
  for (genvar col = 0; col < COL_N; col++) begin : g_col
    vt_tod_col #(
        .COL      (col),
        .ROUND    (1'b0),
        .QUARTER_W(QUARTER_W)
    ) u_rx_col (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_time   (line_r[RX_DEPTH].time_),
        .i_quarter(line_r[RX_DEPTH].quarter),
        .o_sec    (o_rx_col_ts[col].sec),
        .o_ns     (o_rx_col_ts[col].ns),
        .o_frac   (o_rx_col_ts[col].frac)
    );
  end

  // SECOND TICK
  logic sec_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sec_tick_r <= 1'b0;
    end else begin
      sec_tick_r <= (line_r[HOST_DEPTH-1].time_.sec != line_r[HOST_DEPTH].time_.sec);
    end
  end

  assign o_sec_tick = sec_tick_r;

  // JUMP
  // A SET or STEP applied in cycle f is in the master counter from f + 2,
  // which leads the host view by MASTER_LEAD cycles. o_jump marks the cycle
  // f + JUMP_LAG, and the wait shows until then.
  localparam int JUMP_LAG = MASTER_LEAD + 2;

  logic [JUMP_LAG-1:0] jump_line_r;
  logic                jump_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_line_r <= '0;
    end else begin
      jump_line_r <= {jump_line_r[JUMP_LAG-2:0], jump_fire};
    end
  end

  assign o_jump    = jump_line_r[JUMP_LAG-1];
  assign jump_wait = jump_pend_r || (jump_line_r[JUMP_LAG-2:0] != '0);

  // PPS CAPTURE
  // Two synchronizer flops and the edge register put the capture PPS_SYNC_LAG
  // cycles after the edge, so the time is taken that much deeper in the line.
  // The synchronizer and the previous sample keep sampling through reset, so
  // a PPS held high across a reset is not taken for a rising edge. Edge
  // detection stays off for the first two cycles after reset, whose samples
  // come from before cycle 0.
  localparam int ARM_CYCLES = 2;

  logic                  pps_sync;
  logic                  pps_prev_r;
  logic [ARM_CYCLES-1:0] pps_arm_r;
  logic                  pps_edge_r;
  tod_t                  pps_time_r;
  logic                  pps_seen_r;

  vt_sync #(
      .STAGES(2),
      .RESET (1'b0)
  ) u_pps_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_pps),
      .o_q    (pps_sync)
  );

  always_ff @(posedge i_clk) begin
    pps_prev_r <= pps_sync;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_arm_r  <= '0;
      pps_edge_r <= 1'b0;
      pps_time_r <= '0;
      pps_seen_r <= 1'b0;
    end else begin
      pps_arm_r  <= {pps_arm_r[ARM_CYCLES-2:0], 1'b1};
      pps_edge_r <= pps_arm_r[ARM_CYCLES-1] && pps_sync && !pps_prev_r;
      if (pps_edge_r) begin
        pps_time_r <= line_r[PPS_DEPTH].time_;
        pps_seen_r <= 1'b1;
      end
    end
  end

  // SCHEDULE TIME
  stime_t stime_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stime_r <= '0;
    end else begin
      stime_r <= stime_r + STIME_W'(STIME_STEP);
    end
  end

  assign o_stime = stime_r;

  // STATUS
  always_comb begin
    o_stat.now         = line_r[HOST_DEPTH].time_;
    o_stat.pps         = pps_time_r;
    o_stat.pps_seen    = pps_seen_r;
    o_stat.slew_active = slew_active_r;
    o_stat.jump_wait   = jump_wait;
    o_stat.stime       = stime_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (RX_DEPTH >= 1 && HOST_DEPTH >= 2 && PPS_DEPTH >= HOST_DEPTH)
    else $fatal(1, "vt_tod: pipeline offsets do not fit the delay line");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl.set |-> i_ctrl.set_ns < NS_PER_SEC)
  else $error("vt_tod: SET nanoseconds out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl.step |-> i_ctrl.step_ns < NS_PER_SEC
  )
  else $error("vt_tod: STEP nanoseconds out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_now |=> !step_now)
  else $error("vt_tod: STEP in two consecutive cycles");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctrl.set || i_ctrl.step) |=>
      jump_wait)
  else $error("vt_tod: SET or STEP without the wait");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctrl.set || i_ctrl.step) |->
      !merge_r && !fold_r)
  else $error("vt_tod: SET or STEP during the merge of the one before");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slew_active_nxt |-> !slew_hi[INC_HI_W-1])
  else $error("vt_tod: slewed increment below zero");
  for (genvar col = 0; col < COL_N; col++) begin : g_stamp_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        stamp_ns_r[col]
    ) |-> stamp_ns_r[col] < {NS_PER_SEC, 1'b0})
    else $error("vt_tod: transmit stamp more than one second over");
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) norm_r.time_.ns < NS_PER_SEC)
  else $error("vt_tod: normalized nanoseconds out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load_r |-> ns_r <= NS_PER_SEC + 32'd512)
  else $error("vt_tod: master nanoseconds out of range");
`endif

endmodule
