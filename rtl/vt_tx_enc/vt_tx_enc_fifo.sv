// Store-and-forward frame FIFO feeding 256-bit halves to the launch stage.
module vt_tx_enc_fifo
  import vt_pkg::*;
  import vt_tx_enc_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_beat_valid,
    input  beat_t                     i_beat,
    input  frame_info_t               i_info,
    output logic                      o_beat_ready,
    output logic         [       4:0] o_half_count,
    output logic         [HALF_W-1:0] o_half_first,
    output logic         [HALF_W-1:0] o_half_second,
    input  logic         [       1:0] i_half_pop,
    output logic                      o_info_valid,
    output enc_info_t                 o_info,
    output logic         [  NS_W-1:0] o_info_ns_prev,  // key nanoseconds plus 10^9
    input  logic                      i_info_pop,
    output logic                      o_frame_ready,
    input  logic                      i_desc_valid,
    // The PTP offset has no writer in the encoder yet.
    // verilator lint_off UNUSEDSIGNAL
    input  launch_desc_t              i_desc,
    // verilator lint_on UNUSEDSIGNAL
    output frame_desc_t               o_desc           // head frame's launch descriptor
);

  localparam int BANK_DEPTH = ROW_N / 2;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int STAGE_N = 2;
  localparam int HQ_PTR_W = $clog2(HALF_QUEUE_N);
  localparam int HQ_CNT_W = HQ_PTR_W + 1;
  localparam int INFO_CNT_W = $clog2(INFO_QUEUE_N + 1);
  localparam int COMPLETE_W = ROW_PTR_W;
  localparam int CREDIT_W = ((HQ_CNT_W > INFO_CNT_W) ? HQ_CNT_W : INFO_CNT_W) + 2;

  // INPUT ROW
  fifo_row_t in_row;

  always_comb begin
    in_row                    = '0;
    in_row.data               = i_beat.data;
    in_row.meta.sop           = i_beat.sop;
    in_row.meta.eop           = i_beat.eop;
    in_row.meta.nbytes        = i_beat.nbytes;
    in_row.meta.info.key      = i_info.desc.key;
    in_row.meta.info.tod_gate = i_info.desc.tod_gate;
    in_row.meta.info.tod_key  = i_info.desc.tod_key;
    in_row.meta.info.len      = i_info.desc.len;
    in_row.meta.info.fcs_err  = i_info.fcs_err;
  end

  // POINTERS AND STAGING
  // A write waits in staging while the read uses its bank. Reads run on
  // consecutive rows and so alternate banks, which bounds the wait to one
  // cycle.
  fifo_row_t                  stage_row_r                                       [     STAGE_N];
  fifo_row_t                  stage_row_nxt                                     [     STAGE_N];
  logic      [           1:0] stage_cnt_r;
  logic      [           1:0] stage_cnt_nxt;
  logic      [ ROW_PTR_W-1:0] accept_ptr_r;  // rows accepted
  logic      [ ROW_PTR_W-1:0] accept_ptr_nxt;
  logic      [ ROW_PTR_W-1:0] commit_ptr_r;  // rows written to the banks
  logic      [ ROW_PTR_W-1:0] commit_ptr_nxt;
  logic      [ ROW_PTR_W-1:0] read_ptr_r;  // rows read out
  logic      [ ROW_PTR_W-1:0] read_ptr_nxt;
  logic      [COMPLETE_W-1:0] complete_r;  // stored frames not yet launched
  logic      [COMPLETE_W-1:0] complete_nxt;
  logic                       ready_r;
  logic                       ready_nxt;
  logic                       accept;
  logic                       in_frame_r;  // the last beat taken was not an eop
  logic                       in_frame_nxt;
  logic      [DESC_CNT_W-1:0] frames_r;  // frames begun and not yet launched
  logic      [DESC_CNT_W-1:0] frames_nxt;
  logic                       commit;
  logic                       read_en;
  logic                       read_bank;
  logic                       write_bank;
  logic      [ ROW_PTR_W-1:0] used_nxt;

  // READ PIPELINE
  logic                       read1_valid_r;
  logic                       read1_bank_r;
  logic                       read2_valid_r;
  fifo_row_t                  read2_row_r;
  fifo_row_t                  bank_rdata                                        [           2];
  logic      [           1:0] push_halves;
  logic      [  HQ_CNT_W-1:0] in_flight;
  logic      [INFO_CNT_W-1:0] info_count;
  logic                       info_push_ready;
  logic                       credit_ok;

  // HALF QUEUE
  logic      [    HALF_W-1:0] half_mem                                          [HALF_QUEUE_N];
  logic      [  HQ_PTR_W-1:0] half_head_r;
  logic      [  HQ_CNT_W-1:0] half_count_r;
  logic      [  HQ_PTR_W-1:0] half_tail;

  assign accept = i_beat_valid && o_beat_ready;
  assign in_flight = HQ_CNT_W'(2) * (HQ_CNT_W'(read1_valid_r) + HQ_CNT_W'(read2_valid_r));
  assign credit_ok = (CREDIT_W'(half_count_r) + CREDIT_W'(in_flight) + CREDIT_W'(2) <=
                      CREDIT_W'(HALF_QUEUE_N)) &&
      (CREDIT_W'(info_count) + CREDIT_W'(read1_valid_r) + CREDIT_W'(read2_valid_r) + CREDIT_W'(1) <=
       CREDIT_W'(INFO_QUEUE_N));
  assign read_en = (read_ptr_r != commit_ptr_r) && credit_ok;
  assign read_bank = read_ptr_r[0];
  assign write_bank = commit_ptr_r[0];
  assign commit = (stage_cnt_r != '0) && !(read_en && (read_bank == write_bank));

  always_comb begin
    stage_row_nxt  = stage_row_r;
    stage_cnt_nxt  = stage_cnt_r;
    accept_ptr_nxt = accept_ptr_r;
    commit_ptr_nxt = commit_ptr_r;
    read_ptr_nxt   = read_ptr_r;
    complete_nxt   = complete_r;

    if (commit) begin
      stage_row_nxt[0] = stage_row_r[1];
      stage_cnt_nxt    = stage_cnt_nxt - 2'd1;
      commit_ptr_nxt   = commit_ptr_r + 1'b1;
    end

    if (accept) begin
      stage_row_nxt[stage_cnt_nxt[0]] = in_row;
      stage_cnt_nxt                   = stage_cnt_nxt + 2'd1;
      accept_ptr_nxt                  = accept_ptr_r + 1'b1;
    end

    if (read_en) begin
      read_ptr_nxt = read_ptr_r + 1'b1;
    end

    if (commit && stage_row_r[0].meta.eop) begin
      complete_nxt = complete_nxt + 1'b1;
    end

    if (i_info_pop) begin
      complete_nxt = complete_nxt - 1'b1;
    end

    // A frame is begun only while its launch descriptor will find room.
    in_frame_nxt = accept ? !i_beat.eop : in_frame_r;
    frames_nxt = frames_r + DESC_CNT_W'(accept && i_beat.sop) - DESC_CNT_W'(i_info_pop);

    used_nxt = accept_ptr_nxt - read_ptr_nxt;
    ready_nxt = (used_nxt < ROW_PTR_W'(ROW_N)) && (stage_cnt_nxt < 2'(STAGE_N)) &&
        (in_frame_nxt || (frames_nxt < DESC_CNT_W'(LAUNCH_DESC_N)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_cnt_r  <= '0;
      accept_ptr_r <= '0;
      commit_ptr_r <= '0;
      read_ptr_r   <= '0;
      complete_r   <= '0;
      ready_r      <= 1'b1;
      in_frame_r   <= 1'b0;
      frames_r     <= '0;
    end else begin
      stage_cnt_r  <= stage_cnt_nxt;
      accept_ptr_r <= accept_ptr_nxt;
      commit_ptr_r <= commit_ptr_nxt;
      read_ptr_r   <= read_ptr_nxt;
      complete_r   <= complete_nxt;
      ready_r      <= ready_nxt;
      in_frame_r   <= in_frame_nxt;
      frames_r     <= frames_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_row_r <= stage_row_nxt;
  end

  // A beat taken in a reset cycle is dropped, and so is its sender's copy,
  // because the sender is reset at the same edge.
  assign o_beat_ready = ready_r;

  // LAUNCH DESCRIPTORS
  // A descriptor comes a few cycles after its frame's last beat. The head
  // frame is complete once its last row is stored and its descriptor is here.
  logic                         desc_valid;
  logic        [DESC_CNT_W-1:0] desc_count;
  frame_desc_t                  desc_in;

  always_comb begin
    desc_in.sig_valid     = i_desc.sig_valid;
    desc_in.sig_pos       = i_desc.sig_pos;
    desc_in.sig_crc_part  = i_desc.sig_crc_part;
    desc_in.csum_kind     = i_desc.csum_kind;
    desc_in.csum_pos      = i_desc.csum_pos[CSUM_POS_W-1:0];
    desc_in.csum_part     = i_desc.csum_part;
    desc_in.csum_sig_mask = i_desc.csum_sig_mask;
    desc_in.csum_sig_odd  = i_desc.csum_sig_odd;
    desc_in.csum_skip     = i_desc.csum_skip;
  end

  vt_tx_enc_desc u_desc_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_desc_valid),
      .i_desc (desc_in),
      .o_valid(desc_valid),
      .o_desc (o_desc),
      .i_pop  (i_info_pop),
      .o_count(desc_count)
  );

  assign o_frame_ready = (complete_r != '0) && desc_valid;

  // BANKS
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic               bank_en;
    logic               bank_we;
    logic [BANK_AW-1:0] bank_addr;
    logic [  ROW_W-1:0] bank_out;

    assign bank_we   = commit && (write_bank == 1'(bank));
    assign bank_en   = bank_we || (read_en && (read_bank == 1'(bank)));
    assign bank_addr = bank_we ? commit_ptr_r[BANK_AW:1] : read_ptr_r[BANK_AW:1];

    vt_ram_1p #(
        .WIDTH(ROW_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en),
        .i_we   (bank_we),
        .i_addr (bank_addr),
        .i_wdata(stage_row_r[0]),
        .o_rdata(bank_out)
    );

    assign bank_rdata[bank] = bank_out;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read1_valid_r <= 1'b0;
      read2_valid_r <= 1'b0;
    end else begin
      read1_valid_r <= read_en;
      read2_valid_r <= read1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read1_bank_r <= read_bank;
    if (read1_valid_r) begin
      read2_row_r <= bank_rdata[read1_bank_r];
    end
  end

  // HALF QUEUE
  assign push_halves = !read2_valid_r ? 2'd0 : (read2_row_r.meta.nbytes > 7'(HALF_BYTES)) ? 2'd2 :
      2'd1;
  assign half_tail = half_head_r + HQ_PTR_W'(half_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_head_r  <= '0;
      half_count_r <= '0;
    end else begin
      half_head_r  <= half_head_r + HQ_PTR_W'(i_half_pop);
      half_count_r <= half_count_r + HQ_CNT_W'(push_halves) - HQ_CNT_W'(i_half_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_halves != 2'd0) begin
      half_mem[half_tail] <= read2_row_r.data[HALF_W-1:0];
    end
    if (push_halves == 2'd2) begin
      half_mem[half_tail+1'b1] <= read2_row_r.data[BEAT_W-1:HALF_W];
    end
  end

  assign o_half_count  = 5'(half_count_r);
  assign o_half_first  = half_mem[half_head_r];
  assign o_half_second = half_mem[half_head_r+1'b1];

  // FRAME INFO QUEUE
  // The gate also compares the time-of-day key as counted from the second
  // before, which is added here so that the compare stage has no adder. The
  // head sits in its own register, so that the key compares of the launch
  // stage start at a register rather than behind the queue's read mux.
  logic      [NS_W-1:0] push_ns_prev;
  logic                 queue_valid;
  enc_info_t            queue_info;
  logic      [NS_W-1:0] queue_ns_prev;
  logic                 queue_pop;
  logic                 head_valid_r;
  enc_info_t            head_info_r;
  logic      [NS_W-1:0] head_ns_prev_r;

  assign push_ns_prev = read2_row_r.meta.info.tod_key.ns + NS_PER_SEC;
  assign queue_pop = queue_valid && (!head_valid_r || i_info_pop);

  vt_fifo #(
      .WIDTH(INFO_W + NS_W),
      .DEPTH(INFO_QUEUE_N)
  ) u_info_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read2_valid_r && read2_row_r.meta.sop),
      .o_ready(info_push_ready),
      .i_data ({read2_row_r.meta.info, push_ns_prev}),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data ({queue_info, queue_ns_prev}),
      .o_count(info_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (!head_valid_r || i_info_pop) begin
      head_valid_r <= queue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      head_info_r    <= queue_info;
      head_ns_prev_r <= queue_ns_prev;
    end
  end

  assign o_info_valid   = head_valid_r;
  assign o_info         = head_info_r;
  assign o_info_ns_prev = head_ns_prev_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (stage_cnt_r < 2'(STAGE_N)))
  else $error("vt_tx_enc_fifo: staging overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |->
      (int'(desc_count) < LAUNCH_DESC_N))
  else $error("vt_tx_enc_fifo: launch descriptor queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid &&
      (i_desc.csum_kind != L4_NONE) |-> (i_desc.csum_pos < LEN_W'(1 << CSUM_POS_W)))
  else $error("vt_tx_enc_fifo: checksum field beyond the header bytes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> !i_desc.ptp_valid)
  else $error("vt_tx_enc_fifo: PTP fields in a launch descriptor");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      DESC_CNT_W'(desc_count + DESC_CNT_W'(in_frame_r)) <= frames_r)
  else $error("vt_tx_enc_fifo: launch descriptor without its frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_r <= DESC_CNT_W'(LAUNCH_DESC_N))
  else $error("vt_tx_enc_fifo: more frames than launch descriptors");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |->
      (int'(ROW_PTR_W'(accept_ptr_r - read_ptr_r)) < ROW_N))
  else $error("vt_tx_enc_fifo: row overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(half_count_r) + int'(push_halves) <= HALF_QUEUE_N))
  else $error("vt_tx_enc_fifo: half queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(i_half_pop) <= int'(half_count_r)))
  else $error("vt_tx_enc_fifo: half queue underflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read2_valid_r && read2_row_r.meta.sop) |-> info_push_ready)
  else $error("vt_tx_enc_fifo: info queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_info_pop |-> (o_info_valid &&
      o_frame_ready))
  else $error("vt_tx_enc_fifo: launch of a frame not stored whole");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat
  ) && (!i_beat.sop || $stable(
      i_info
  )))
  else $error("vt_tx_enc_fifo: beat changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_beat.nbytes != '0) && (i_beat.eop || (i_beat.nbytes == 7'(BEAT_BYTES))))
  else $error("vt_tx_enc_fifo: malformed beat");

  // Halves in order: the low half of a row pushed behind n halves is at the
  // head, or next to it, once all but at most one of them are popped.
  // The local variables of this sequence are misread by Verilator, which
  // fires on correct traffic, so the property runs in the simulator only.
`ifndef VERILATOR
  // verilog_format: off
  // verilator lint_off SIDEEFFECT
  property p_half_order;
    logic [HALF_W-1:0] value;
    logic [HQ_CNT_W-1:0] ahead;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && (push_halves != 2'd0), value = read2_row_r.data[HALF_W-1:0],
     ahead = half_count_r - HQ_CNT_W'(i_half_pop))
    ##1 (i_rst_n && (ahead >= HQ_CNT_W'(2)), ahead = ahead - HQ_CNT_W'(i_half_pop))[*0:$]
    ##1 (i_rst_n && (ahead < HQ_CNT_W'(2))) |-> (((ahead == '0) ? o_half_first : o_half_second) == value);
  endproperty
  assert property (p_half_order)
  else $error("vt_tx_enc_fifo: half out of order or changed");
  // verilator lint_on SIDEEFFECT
  // verilog_format: on
`endif
`endif

endmodule
