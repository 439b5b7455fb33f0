// Constants, register map and small helpers taken from the interface specification.

// SIZES
localparam int NUM_TX_STREAMS = 256;
localparam int NUM_RX_STREAMS = 1024;
localparam int WORD_BYTES = 32;
localparam int COLUMN_BYTES = 8;
localparam int TEMPLATE_BYTES = 131072;
localparam int SIGNATURE_BYTES = 20;
localparam int MIN_LEN = 64;
localparam int MAX_LEN = 9216;
localparam longint unsigned START_LEAD_BYTES = 28672;
localparam longint unsigned STIME_MASK = 64'h0000_FFFF_FFFF_FFFF;
localparam longint unsigned NS_PER_SEC = 64'd1_000_000_000;

// CONTROL CHARACTERS
localparam byte unsigned CH_IDLE = 8'h07;
localparam byte unsigned CH_START = 8'hFB;
localparam byte unsigned CH_TERM = 8'hFD;
localparam byte unsigned CH_ERROR = 8'hFE;
localparam byte unsigned PREAMBLE_BYTE = 8'h55;
localparam byte unsigned SFD_BYTE = 8'hD5;

// RESPONSES
localparam bit [1:0] RESP_OKAY = 2'd0;
localparam bit [1:0] RESP_SLVERR = 2'd2;

// CONTROL AND STATUS REGISTERS
localparam bit [19:0] REG_ID = 20'h00000;
localparam bit [19:0] REG_VERSION = 20'h00004;
localparam bit [19:0] REG_CTRL = 20'h00008;
localparam bit [19:0] REG_CMD = 20'h0000C;
localparam bit [19:0] REG_STATUS = 20'h00010;
localparam bit [19:0] REG_STREAM_CMD = 20'h00014;
localparam bit [19:0] REG_START_KEY_LO = 20'h00018;
localparam bit [19:0] REG_START_KEY_HI = 20'h0001C;
localparam bit [19:0] REG_STIME_LO = 20'h00020;
localparam bit [19:0] REG_STIME_HI = 20'h00024;
localparam bit [19:0] REG_PORT_IPG = 20'h00028;
localparam bit [19:0] REG_TOD_SEC = 20'h00040;
localparam bit [19:0] REG_TOD_NS = 20'h00044;
localparam bit [19:0] REG_TOD_FRAC = 20'h00048;
localparam bit [19:0] REG_TOD_INC_NS = 20'h0004C;
localparam bit [19:0] REG_TOD_INC_FRAC = 20'h00050;
localparam bit [19:0] REG_TOD_SET_SEC = 20'h00054;
localparam bit [19:0] REG_TOD_SET_NS = 20'h00058;
localparam bit [19:0] REG_TOD_STEP_SEC = 20'h0005C;
localparam bit [19:0] REG_TOD_STEP_NS = 20'h00060;
localparam bit [19:0] REG_TOD_SLEW_FRAC = 20'h00064;
localparam bit [19:0] REG_TOD_SLEW_CYCLES = 20'h00068;
localparam bit [19:0] REG_TOD_CMD = 20'h0006C;
localparam bit [19:0] REG_TOD_STATUS = 20'h00070;
localparam bit [19:0] REG_PPS_SEC = 20'h00074;
localparam bit [19:0] REG_PPS_NS = 20'h00078;
localparam bit [19:0] REG_PPS_FRAC = 20'h0007C;
localparam bit [19:0] REG_STREAM_RUNNING = 20'h00080;
localparam bit [19:0] REG_PORT_COUNTERS = 20'h00400;
localparam int PC_TX_CSUM_SKIP = 64;  // counter index beyond the histogram bins

// ANALYZER CONFIGURATION
localparam bit [19:0] REG_AN_FIRST_SEQ = 20'h01000;
localparam bit [19:0] REG_AN_MAX_LEN = 20'h01004;
localparam bit [19:0] REG_AN_SIG_OFFSET = 20'h01008;

// WINDOWS
localparam bit [19:0] STREAM_TABLE_BASE = 20'h08000;
localparam bit [19:0] STREAM_EXT_BASE = 20'h10000;
localparam bit [19:0] TEMPLATE_BASE = 20'h20000;
localparam bit [19:0] RESULTS_BASE = 20'h40000;
localparam int STREAM_STRIDE = 128;

// CMD BITS
localparam bit [31:0] CMD_STREAM_COMMIT = 32'h01;
localparam bit [31:0] CMD_AN_COMMIT = 32'h02;
localparam bit [31:0] CMD_SNAPSHOT = 32'h04;
localparam bit [31:0] CMD_PORT_CLEAR = 32'h08;
localparam bit [31:0] CMD_RX_STATE_CLEAR = 32'h10;
localparam bit [31:0] CMD_RX_COUNT_CLEAR = 32'h20;

localparam bit [31:0] TOD_CMD_SET = 32'h1;
localparam bit [31:0] TOD_CMD_STEP = 32'h2;
localparam bit [31:0] TOD_CMD_SLEW = 32'h4;

localparam int STREAM_OP_START = 1;
localparam int STREAM_OP_STOP = 2;

// STREAM TABLE WORDS
localparam int W_GEN_CTRL = 0;
localparam int W_LEN_A = 1;
localparam int W_LEN_B = 2;
localparam int W_LEN_STEP = 3;
localparam int W_GAP = 4;
localparam int W_PERIOD_LO = 5;
localparam int W_PERIOD_HI = 6;
localparam int W_PERIOD_REM = 7;
localparam int W_PERIOD_DEN = 8;
localparam int W_REPEAT = 9;
localparam int W_FIRST_SEQ = 10;
localparam int W_BLD_CTRL = 16;
localparam int W_TPL_BASE = 17;
localparam int W_TPL_LEN = 18;
localparam int W_SIG_OFFSET = 19;
localparam int W_PRBS_SEED = 20;
localparam int W_IP_CTRL = 21;  // [0] IP_EN, [1] IP_V6, [2] L4_EN, [13:8] IP_OFFSET
localparam int W_MOD_CTRL = 22;  // + modifier
localparam int W_MOD_MASK = 26;  // + modifier
localparam int X_MOD_START = 16;  // extension word, + 4 * modifier
localparam int X_MOD_END = 17;
localparam int X_MOD_STEP = 18;
localparam int NUM_MODIFIERS = 4;
localparam int MOD_OFF = 0;
localparam int MOD_INCREMENT = 1;
localparam int MOD_DECREMENT = 2;
localparam int MOD_RANDOM = 3;

// RESULT WORDS
localparam int R_EXPECTED = 0;
localparam int R_WINDOW = 1;
localparam int R_FILL = 3;
localparam int R_IN_ORDER = 4;
localparam int R_LOST = 6;
localparam int R_REORDERED = 8;
localparam int R_DUPLICATE = 10;
localparam int R_LATE = 12;
localparam int R_COUNT = 16;
localparam int R_LAT_MIN = 18;
localparam int R_LAT_MAX = 20;
localparam int R_LAT_SUM = 22;
localparam int R_LAT_LAST = 24;
localparam int R_PDV_MIN = 26;
localparam int R_PDV_MAX = 28;
localparam int R_PDV_SUM = 30;

// PORT COUNTER INDICES
typedef enum int {
  PC_TX_FRAMES,
  PC_TX_BYTES,
  PC_TX_FCS_ERR,
  PC_TX_SIG_NOFIT,
  PC_RX_FRAMES,
  PC_RX_BYTES,
  PC_RX_FCS_ERR,
  PC_RX_RUNT,
  PC_RX_OVERSIZE,
  PC_RX_CODE_ERR,
  PC_RX_SIG_ERR,
  PC_RX_UNTRACKED,
  PC_TX_FRAMES_LAST_SEC,
  PC_TX_BYTES_LAST_SEC,
  PC_RX_FRAMES_LAST_SEC,
  PC_RX_BYTES_LAST_SEC,
  PC_COUNT
} tb_port_counter_e;

typedef byte unsigned tb_bytes_t[];

// Headers that the L3 correction found, read before the modifiers
typedef struct {
  bit acting;
  bit ipv6;
  int o;
  int h;
  int u;
  byte unsigned protocol;
} tb_l3_layout;

// Transport correction of one built frame
typedef enum int {
  CSUM_NONE,  // not asked for, or no UDP or TCP segment
  CSUM_WRITTEN,
  CSUM_SKIP_FIELD,  // the field does not lie before L-4
  CSUM_SKIP_SIGNATURE  // the signature covers a field that the sum depends on
} tb_csum_e;

typedef struct {
  tb_csum_e outcome;
  bit ipv6;
  int o;
  bit tcp;
  int u;
  int field;
  bit [15:0] value;
  bit from_zero;  // UDP's computed 0x0000, sent as 0xFFFF
  bit receiver_valid;  // a receiver finds the segment and its checksum holds
  bit [5:0] cause;  // CAUSE_* bits of a skipped frame
  bit odd_signature;  // written, a signature byte in the segment at an odd distance from u
} tb_csum_result;

localparam int CAUSE_FIELD_PAST_END = 0;
localparam int CAUSE_SIG_FIELD = 1;
localparam int CAUSE_SIG_ADDRESSES = 2;
localparam int CAUSE_SIG_PROTOCOL = 3;
localparam int CAUSE_SIG_L3_LENGTH = 4;
localparam int CAUSE_SIG_UDP_LENGTH = 5;
typedef class tb_stream_cfg;
typedef class tb_rx_verdict;

// DPI
import "DPI-C" function int unsigned tb_zlib_crc32(
  input byte unsigned data  [],
  input int unsigned  length
);
import "DPI-C" function int tb_transport_sum(
  input byte unsigned data  [],
  input int unsigned  length,
  input int unsigned  ip
);
import "DPI-C" function int tb_pcap_open(input string path);
import "DPI-C" function void tb_pcap_write(
  input byte unsigned data  [],
  input int unsigned  length,
  input int unsigned  sec,
  input int unsigned  nsec
);
import "DPI-C" function void tb_pcap_close();

// Dynamic arrays cannot be passed to open-array DPI arguments in every simulator, so
// frames are copied into a fixed array first.
localparam int DPI_BUFFER_BYTES = 16384;

function automatic bit [31:0] crc32_of(const ref tb_bytes_t data, input int first,
                                       input int length);
  byte unsigned buffer[DPI_BUFFER_BYTES];
  for (int i = 0; i < length; i++) buffer[i] = data[first+i];
  return tb_zlib_crc32(buffer, length);
endfunction

// A receiver's sum over the transport segment of a frame without its FCS, its IP header at
// byte ip: 0xFFFF when the checksum holds, -2 for UDP over IPv4 without a checksum, -1 for no
// UDP or TCP segment
function automatic int transport_sum_of(const ref tb_bytes_t data, input int length, input int ip);
  byte unsigned buffer[DPI_BUFFER_BYTES];
  for (int i = 0; i < length; i++) buffer[i] = data[i];
  return tb_transport_sum(buffer, length, ip);
endfunction

function automatic void pcap_write(const ref tb_bytes_t data, input int length,
                                   input bit [31:0] sec, input bit [31:0] ns);
  byte unsigned buffer[DPI_BUFFER_BYTES];
  for (int i = 0; i < length; i++) buffer[i] = data[i];
  tb_pcap_write(buffer, length, sec, ns);
endfunction

// HELPERS
function automatic longint unsigned round_up8(longint unsigned value);
  return (value + 7) & ~64'd7;
endfunction

function automatic bit stime_before(longint unsigned a, longint unsigned b);
  longint unsigned diff;
  diff = (a - b) & STIME_MASK;
  return diff[47] == 1'b1;
endfunction

function automatic string hex_bytes(const ref tb_bytes_t data, input int first, input int count);
  string text = "";
  for (int i = first; i < first + count && i < data.size(); i++)
  text = {text, $sformatf("%02x", data[i])};
  return text;
endfunction
