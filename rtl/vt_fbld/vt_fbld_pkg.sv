// Frame builder types and the PRBS31 step matrices.
package vt_fbld_pkg;

  import vt_pkg::*;

  // BEAT COUNTS
  localparam int BEAT_IDX_W = 8;  // beats of a frame, up to 256
  localparam int BEAT_OFS_W = 6;  // byte offset inside a beat
  localparam int BEAT_NB_W = 7;  // byte count of a beat, 1 to 64
  localparam int TPL_ROWS = 2048;  // 64-byte template rows
  localparam int TPL_ROW_W = 11;
  localparam int TPL_LANES = 16;  // 32-bit lanes of a row
  localparam int TPL_LANE_W = 4;
  localparam int TPL_WIN_BYTES = TPL_ROWS * BEAT_BYTES;

  // Frame as queued for the beat sequencer. tpl_beats and tpl_tail split the
  // template length (cut at the frame body) into whole beats and a remainder.
  localparam int PRBS_W = 31;

  // Header work of one frame, applied to its first beat
  localparam int IP_OFFSET_MAX = 44;

  typedef struct packed {
    logic [31:0] value;
    logic [31:0] bits;   // field bits written
    logic [5:0]  last;
  } mod_write_t;

  typedef struct packed {
    mod_write_t [MOD_COUNT-1:0] mods;
    logic                       ip_en;    // enabled and the offset in range
    logic                       ip_v6;
    logic                       l4_en;
    logic [4:0]                 ip_word;  // header offset in 16-bit words
  } fbld_hdr_t;

  typedef struct packed {
    beat_t       beat;
    frame_info_t info;
  } fbld_beat_t;

  typedef struct packed {
    frame_info_t           info;
    logic [TPL_ROW_W-1:0]  tpl_base;
    logic [BEAT_IDX_W-1:0] last_beat;
    logic [BEAT_NB_W-1:0]  last_bytes;
    logic [BEAT_IDX_W-1:0] tpl_beats;
    logic [BEAT_OFS_W-1:0] tpl_tail;
    logic                  prbs;
    logic [PRBS_W-1:0]     prbs_state;  // state at the start of beat tpl_beats
  } fbld_frame_t;

  // PRBS31 MATRICES
  // One step emits s[30] ^ s[27] and shifts it in at bit 0. The step is
  // invertible because the tap at bit 30 is set, so negative step counts work.
  typedef logic [PRBS_W-1:0][PRBS_W-1:0] prbs_mat_t;  // row r: state bits feeding bit r
  typedef logic [BEAT_W-1:0][PRBS_W-1:0] prbs_out_mat_t;  // row t: state bits feeding output t

  function automatic prbs_mat_t prbs_step_matrix(input int steps);
    prbs_mat_t rows;
    prbs_mat_t next;
    for (int row = 0; row < PRBS_W; row++) begin
      rows[row] = PRBS_W'(1) << row;
    end
    for (int step = 0; step < ((steps < 0) ? -steps : steps); step++) begin
      if (steps > 0) begin
        next[0] = rows[30] ^ rows[27];
        for (int row = 1; row < PRBS_W; row++) begin
          next[row] = rows[row-1];
        end
      end else begin
        for (int row = 0; row < PRBS_W - 1; row++) begin
          next[row] = rows[row+1];
        end
        next[30] = rows[0] ^ rows[28];
      end
      rows = next;
    end
    return rows;
  endfunction

  function automatic prbs_out_mat_t prbs_out_matrix();
    prbs_out_mat_t out;
    prbs_mat_t rows;
    prbs_mat_t next;
    for (int row = 0; row < PRBS_W; row++) begin
      rows[row] = PRBS_W'(1) << row;
    end
    for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
      out[bit_index] = rows[30] ^ rows[27];
      next[0] = rows[30] ^ rows[27];
      for (int row = 1; row < PRBS_W; row++) begin
        next[row] = rows[row-1];
      end
      rows = next;
    end
    return out;
  endfunction

  // MODIFIER GENERATOR
  // One step computes r[31] ^ r[21] ^ r[1] ^ r[0] and shifts it in at bit 0.
  localparam int MOD_RAND_W = 32;
  localparam int MOD_RAND_STEPS = 32;  // steps per frame

  typedef logic [MOD_RAND_W-1:0][MOD_RAND_W-1:0] mod_rand_mat_t;

  function automatic mod_rand_mat_t mod_rand_matrix(input int steps);
    mod_rand_mat_t rows;
    mod_rand_mat_t next;
    for (int row = 0; row < MOD_RAND_W; row++) begin
      rows[row] = MOD_RAND_W'(1) << row;
    end
    for (int step = 0; step < steps; step++) begin
      next[0] = rows[31] ^ rows[21] ^ rows[1] ^ rows[0];
      for (int row = 1; row < MOD_RAND_W; row++) begin
        next[row] = rows[row-1];
      end
      rows = next;
    end
    return rows;
  endfunction

  function automatic logic [PRBS_W-1:0] prbs_apply(input prbs_mat_t matrix,
                                                   input logic [PRBS_W-1:0] state);
    logic [PRBS_W-1:0] result;
    for (int row = 0; row < PRBS_W; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

endpackage
