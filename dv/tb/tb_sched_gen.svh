// Generation state of one stream in the model: what the scheduler commits at each release.
class tb_sched_gen;
  int stream;
  tb_stream_cfg cfg;
  int unsigned j;  // next frame number
  bit [31:0] first_seq;  // sequence of frame 0
  longint unsigned key;  // next schedule-time key
  longint unsigned acc;  // rate remainder
  int raw_len;  // stepped length before the limit
  bit [31:0] lfsr;  // length generator
  int position;  // place in the burst
  int bursts;
  longint unsigned k;  // next absolute-time key index
  bit absolute;
  bit [127:0] abs_next;  // next absolute-time key
  bit [127:0] abs_last;  // last key released or skipped
  bit abs_has_last;
  bit on_start_column;  // frame 0 of a timed start keyed at the column of its start time
  bit stopped;
  longint unsigned plan_cycle;
  longint unsigned last_key;
  int last_len;
endclass
