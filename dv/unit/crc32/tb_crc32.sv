// Random frames through the 256-bit CRC engine, checked against zlib.
module tb_crc32;
  import vt_crc32_pkg::*;

  import "DPI-C" function int unsigned vt_zlib_crc32_byte(
    input int unsigned  crc,
    input byte unsigned data
  );

  localparam int FRAMES = 600;
  localparam int LEN_MAX = 9216;

  function automatic int unsigned zlib_crc(input byte unsigned bytes[$]);
    int unsigned crc;
    crc = 0;
    foreach (bytes[index]) crc = vt_zlib_crc32_byte(crc, bytes[index]);
    return crc;
  endfunction

  // FRAME
  class frame_c;
    rand int unsigned len_class;
    rand int unsigned len;
    rand int unsigned first;
    rand int unsigned kind;  // 0 plain, 1 with its FCS, 2 with a bad FCS
    byte unsigned     bytes                                              [$];
    int unsigned      expect_crc;
    bit               expect_residue;

    constraint c_class {len_class inside {[0 : 9]};}
    constraint c_len {
      (len_class < 4) -> len inside {[1 : 96]};
      (len_class inside {[4 : 7]}) -> len inside {[60 : 1518]};
      (len_class >= 8) -> len inside {[1519 : LEN_MAX - 4]};
    }
    constraint c_first {first inside {0, 8, 16, 24};}
    constraint c_kind {kind inside {[0 : 2]};}

    function void post_randomize();
      int unsigned fcs;
      bytes.delete();
      for (int index = 0; index < len; index++) bytes.push_back(8'($urandom));
      if (kind != 0) begin
        fcs = zlib_crc(bytes);
        if (kind == 2) fcs ^= 32'(1) << ($urandom % 32);
        for (int index = 0; index < 4; index++) bytes.push_back(fcs[8*index+:8]);
      end
      expect_crc = zlib_crc(bytes);
      expect_residue = (kind == 1);
    endfunction
  endclass

  // DUT
  logic         clk;
  logic         rst_n;
  logic         in_valid;
  logic         in_sof;
  logic         in_eof;
  logic [  4:0] in_first;
  logic [  4:0] in_last;
  logic [255:0] in_data;
  logic         out_valid;
  logic [ 31:0] out_crc;
  logic         out_residue_ok;

  vt_crc32_256 u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (in_valid),
      .i_sof       (in_sof),
      .i_eof       (in_eof),
      .i_first     (in_first),
      .i_last      (in_last),
      .i_data      (in_data),
      .o_valid     (out_valid),
      .o_crc       (out_crc),
      .o_residue_ok(out_residue_ok)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SCOREBOARD
  typedef struct {
    longint      due;
    int unsigned crc;
    bit          residue;
  } result_t;

  result_t sent         [$];
  result_t pending      [$];
  longint  cycle;
  int      errors;
  int      checked;
  int      residue_hits;
  bit      pkg_done;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_valid && in_eof) begin
      result_t want;
      want = sent.pop_front();
      want.due = cycle + CRC_LAT;
      pending.push_back(want);
    end
    if (rst_n && out_valid) begin
      if (pending.size() == 0) begin
        errors++;
        $error("result with none expected at cycle %0d", cycle);
      end else begin
        result_t want;
        want = pending.pop_front();
        if (want.due != cycle) begin
          errors++;
          $error("result at cycle %0d, expected at %0d", cycle, want.due);
        end
        if (out_crc !== want.crc || out_residue_ok !== want.residue) begin
          errors++;
          $error("crc %08h residue %0b, expected %08h %0b", out_crc, out_residue_ok, want.crc,
                 want.residue);
        end
        checked++;
        if (out_residue_ok) residue_hits++;
      end
    end
  end

  // DRIVER
  task automatic idle();
    in_valid <= 1'b0;
    in_sof   <= 1'bx;
    in_eof   <= 1'bx;
    in_data  <= {8{$urandom}};
    @(posedge clk);
  endtask

  // Sends one frame. A word may be followed by idle cycles, and a reset may be
  // raised after a chosen word, which drops the frame.
  task automatic send(frame_c frame, int unsigned stall_pct, int reset_word);
    int unsigned total;
    int unsigned words;
    total = frame.first + frame.bytes.size();
    words = (total + 31) / 32;
    for (int word = 0; word < words; word++) begin
      logic [255:0] data;
      data = {8{$urandom}};
      for (int index = 0; index < 32; index++) begin
        int position;
        position = 32 * word + index - int'(frame.first);
        if (position >= 0 && position < frame.bytes.size())
          data[8*index+:8] = frame.bytes[position];
      end
      in_valid <= 1'b1;
      in_sof   <= (word == 0);
      in_eof   <= (word == words - 1);
      in_first <= (word == 0) ? 5'(frame.first) : 5'($urandom);
      in_last  <= (word == words - 1) ? 5'((total - 1) % 32) : 5'($urandom);
      in_data  <= data;
      if (word == words - 1) begin
        result_t want;
        want.due = 0;
        want.crc = frame.expect_crc;
        want.residue = frame.expect_residue;
        sent.push_back(want);
      end
      @(posedge clk);
      if (word == reset_word) begin
        in_valid <= 1'b0;
        rst_n <= 1'b0;
        repeat (1 + $urandom % 4) @(posedge clk);
        pending.delete();
        sent.delete();
        rst_n <= 1'b1;
        return;
      end
      if (word != words - 1 && ($urandom % 100) < stall_pct) begin
        repeat (1 + $urandom % 3) idle();
      end
    end
  endtask

  // PACKAGE FUNCTIONS
  task automatic check_pkg();
    byte unsigned bytes[$];
    logic [255:0] data;
    logic [63:0] ts;
    logic [63:0] rest;
    int unsigned want;
    int unsigned got;
    for (int trial = 0; trial < 200; trial++) begin
      int nbytes;
      nbytes = 1 + $urandom % 32;
      data   = {8{$urandom}};
      bytes.delete();
      for (int index = 0; index < nbytes; index++) bytes.push_back(data[8*index+:8]);
      want = zlib_crc(bytes);
      got  = ~crc32_next_n(CRC32_INIT, data, nbytes);
      if (got != want) begin
        errors++;
        $error("crc32_next_n over %0d bytes: %08h, zlib %08h", nbytes, got, want);
      end

      ts   = {$urandom, $urandom};
      rest = {$urandom, $urandom};
      bytes.delete();
      for (int index = 0; index < 8; index++) bytes.push_back(8'h00);
      for (int index = 0; index < 8; index++) bytes.push_back(rest[8*index+:8]);
      if (crc32_sig_part(rest) != zlib_crc(bytes)) begin
        errors++;
        $error("crc32_sig_part mismatch");
      end
      for (int index = 0; index < 8; index++) bytes[index] = ts[8*index+:8];
      if ((crc32_sig_part(rest) ^ crc32_sig_ts_delta(ts)) != zlib_crc(bytes)) begin
        errors++;
        $error("crc32_sig_ts_delta mismatch");
      end

      want = zlib_crc(bytes);
      for (int index = 0; index < 4; index++) bytes.push_back(want[8*index+:8]);
      if (zlib_crc(bytes) != CRC32_RESIDUE) begin
        errors++;
        $error("residue %08h, expected %08h", zlib_crc(bytes), CRC32_RESIDUE);
      end
    end
    pkg_done = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    frame_c frame;
    int     resets;
    cycle = 0;
    errors = 0;
    checked = 0;
    residue_hits = 0;
    pkg_done = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    check_pkg();

    // One-byte and full-word edges first, then random frames. A frame begins
    // in the first cycle after every reset.
    frame  = new();
    resets = 0;
    for (int count = 0; count < FRAMES; count++) begin
      int reset_word;
      if (count < 8) begin
        void'(frame.randomize() with {
          len == ((count < 4) ? 1 : 32 - first);
          first == 8 * (count % 4);
          kind == 0;
        });
      end else begin
        void'(frame.randomize());
      end
      reset_word = (count >= 8 && ($urandom % 50) == 0) ? int'($urandom % 3) : -1;
      if (reset_word >= 0) resets++;
      send(frame, (count % 3 == 0) ? 0 : 20, reset_word);
      if (reset_word < 0 && ($urandom % 4) == 0) begin
        repeat (1 + $urandom % 3) idle();
      end
    end
    in_valid <= 1'b0;
    repeat (CRC_LAT + 4) @(posedge clk);

    if (pending.size() != 0) begin
      errors++;
      $error("%0d results never came", pending.size());
    end
    if (!pkg_done || checked < FRAMES / 2 || residue_hits == 0 || resets == 0) begin
      errors++;
      $error("too little checked: %0d frames, %0d residues, %0d resets", checked, residue_hits,
             resets);
    end
    $display("tb_crc32: %0d frames checked, %0d good FCS, %0d resets, %0d errors", checked,
             residue_hits, resets, errors);
    if (errors != 0) $fatal(1, "tb_crc32 FAILED");
    $display("tb_crc32 PASSED");
    $display("RESULT: PASS");
    $finish;
  end

endmodule
