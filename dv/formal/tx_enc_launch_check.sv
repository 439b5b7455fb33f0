// Formal harness of the launch gate: never before the key, on the first column at or after it when the port is free.
module tx_enc_launch_check
  import vt_pkg::*;
  import vt_tx_enc_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input stime_t     i_stime,
    input logic [4:0] i_half_count,
    input logic       i_info_valid,
    input enc_info_t  i_info,
    input logic       i_frame_ready
);

  // Schedule time of column 0 of the word decided in this cycle, as the port
  // will carry it: the decision runs LAUNCH_LEAD cycles ahead of the port and
  // compares the key against the time one cycle ahead of that.
  localparam stime_t WORD_AHEAD = stime_t'(WORD_BYTES * (LAUNCH_LEAD + 1));
  localparam int FREE_WORDS = 6;  // words after a 64-byte launch until the port is free

  logic [1:0] o_half_pop;
  logic       o_info_pop;
  logic       o_gate_launch;

  vt_tx_enc_launch u_launch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stime       (i_stime),
      .i_ipg         (8'd12),
      .i_half_count  (i_half_count),
      .i_half_first  ('0),
      .i_half_second ('0),
      .o_half_pop    (o_half_pop),
      .i_info_valid  (i_info_valid),
      .i_info        (i_info),
      .i_info_ns_prev('0),
      .i_desc        ('0),
      .i_gate_time   ('0),
      .i_gate_free   ('0),
      .o_info_pop    (o_info_pop),
      .i_frame_ready (i_frame_ready),
      .o_word        (),
      .o_start       (),
      .o_gate_launch (o_gate_launch)
  );

  // RESET IN THE FIRST CYCLE
  logic started_r = 1'b0;
  logic live_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    live_r    <= i_rst_n;
  end

  // SCHEDULE TIME AND FRAME FIFO
  // Schedule time moves one word a cycle. The head frame stays until it is
  // launched, with its first halves there, and is 64 bytes long.
  stime_t    stime_r;
  logic      offered_r;
  logic      offered_rr;
  logic      valid_r;
  enc_info_t info_r;
  logic      popped_r;

  always_ff @(posedge i_clk) begin
    stime_r   <= i_stime;
    offered_r <= i_info_valid && i_frame_ready && i_rst_n;
    offered_rr <= offered_r && !o_info_pop;
    valid_r   <= i_info_valid && i_rst_n;
    info_r    <= i_info;
    popped_r  <= o_info_pop;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
      assume (i_stime == stime_r + stime_t'(WORD_BYTES));
    end
    // The frame FIFO is reset with the gate, so it has no head in the first
    // cycle after the reset, when the key compare still has no time to go by.
    if (!live_r) begin
      assume (!i_info_valid);
    end
    assume (i_stime[4:0] == '0);
    assume (i_info.len == LEN_W'(FRAME_MIN));
    assume (!i_info.tod_gate);
    assume (i_half_count >= 5'd4);
    if (i_frame_ready) begin
      assume (i_info_valid);
    end
    if (valid_r && !popped_r) begin
      assume (i_info_valid && (i_info == info_r));
    end
    if (offered_r && !popped_r) begin
      assume (i_frame_ready);
    end
  end

  // PORT STATE
  stime_t word_pos;
  stime_t start_pos;
  stime_t late;
  stime_t ahead;
  logic [3:0] quiet_r;  // words since the last launch, saturating

  assign word_pos  = stime_r + WORD_AHEAD;
  assign start_pos = word_pos + stime_t'(COL_BYTES * int'(u_launch.start_col));
  assign late      = start_pos - i_info.key;
  assign ahead     = i_info.key - word_pos;  // key against column 0 of this word

  // Keys lie within a quarter of the key space of the port's time, where the
  // modular compare is an order.
  always_comb begin
    assume (ahead[STIME_W-1] == ahead[STIME_W-2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 4'd15;
    end else if (o_info_pop) begin
      quiet_r <= '0;
    end else if (quiet_r != 4'd15) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (started_r && live_r && i_rst_n) begin
      // never before the key
      if (o_info_pop) begin
        assert (!late[STIME_W-1]);
      end

      // with the port free, a frame offered since two words before starts on
      // the first column at or after its key, and one due in this word
      // starts in it
      if (o_info_pop && offered_rr && (quiet_r >= 4'(FREE_WORDS))) begin
        assert (late < stime_t'(COL_BYTES));
      end
      if (offered_r && i_info_valid && i_frame_ready && (quiet_r >= 4'(FREE_WORDS)) &&
          (ahead[STIME_W-1] || (ahead <= stime_t'(WORD_BYTES - COL_BYTES)))) begin
        assert (o_info_pop);
      end
    end
  end

endmodule
