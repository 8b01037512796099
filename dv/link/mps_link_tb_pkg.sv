// ============================================================================
// mps_link_tb_pkg.sv : cell link testbench frame and cell helpers
// ============================================================================

package mps_link_tb_pkg;

  // --------------------------------------------------------------------------
  // Widths and codes
  // --------------------------------------------------------------------------
  localparam int DATA_W     = 256;
  localparam int SIDE_W     = 32;
  localparam int BEATS      = 8;
  localparam int SEQ_SPACE  = 1024;

  localparam logic [1:0] KIND_IDLE     = 2'd0;
  localparam logic [1:0] KIND_DATA     = 2'd1;
  localparam logic [1:0] KIND_INIT     = 2'd2;
  localparam logic [1:0] KIND_RESERVED = 2'd3;

  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;

  // Channel fault requests: which frames match, and what is done to them
  localparam int MATCH_ANY         = 0;
  localparam int MATCH_IDLE        = 1;
  localparam int MATCH_DATA        = 2;
  localparam int MATCH_DATA_FIRST  = 3;
  localparam int MATCH_DATA_REPLAY = 4;
  localparam int MATCH_INIT        = 5;
  localparam int MATCH_NAK         = 6;
  localparam int MATCH_DATA_SEQ    = 7;

  localparam int ACT_NONE        = 0;
  localparam int ACT_CORRUPT     = 1;
  localparam int ACT_DROP_BEAT   = 2;
  localparam int ACT_DROP_FRAME  = 3;
  localparam int ACT_CLEAR_START = 4;
  localparam int ACT_SET_START   = 5;

  // Register offsets
  localparam logic [11:0] REG_CONTROL      = 12'h000;
  localparam logic [11:0] REG_REPLAY_TIMER = 12'h004;
  localparam logic [11:0] REG_RETRY_LIMIT  = 12'h008;
  localparam logic [11:0] REG_LOSS_TIME    = 12'h00C;
  localparam logic [11:0] REG_HOLDOFF      = 12'h010;
  localparam logic [11:0] REG_STATUS       = 12'h014;
  localparam logic [11:0] REG_INT_STATUS   = 12'h018;
  localparam logic [11:0] REG_INT_ENABLE   = 12'h01C;
  localparam logic [11:0] REG_PARAMS       = 12'h020;
  localparam logic [11:0] REG_COUNTERS     = 12'h040;

  // Counter indices
  localparam int CNT_FRAMES_SENT     = 0;
  localparam int CNT_FRAMES_RECEIVED = 1;
  localparam int CNT_DATA_SENT       = 2;
  localparam int CNT_DATA_REPLAYED   = 3;
  localparam int CNT_CRC_ERRORS      = 4;
  localparam int CNT_FRAME_ERRORS    = 5;
  localparam int CNT_SEQ_ERRORS      = 6;
  localparam int CNT_DUPLICATES      = 7;
  localparam int CNT_NAKS_SENT       = 8;
  localparam int CNT_NAKS_RECEIVED   = 9;
  localparam int CNT_TIMER_EXPIRIES  = 10;
  localparam int CNT_LINK_RESETS     = 11;
  localparam int CNT_CELLS_DISCARDED = 12;
  localparam int CNT_CELLS_ACCEPTED  = 13;
  localparam int CNT_CELLS_DELIVERED = 14;
  localparam int CNT_STALE_FRAMES    = 15;
  localparam int NUM_COUNTERS        = 16;

  localparam string COUNTER_NAME[NUM_COUNTERS] = '{
    "FRAMES_SENT", "FRAMES_RECEIVED", "DATA_SENT", "DATA_REPLAYED", "CRC_ERRORS",
    "FRAME_ERRORS", "SEQ_ERRORS", "DUPLICATES", "NAKS_SENT", "NAKS_RECEIVED",
    "TIMER_EXPIRIES", "LINK_RESETS", "CELLS_DISCARDED", "CELLS_ACCEPTED",
    "CELLS_DELIVERED", "STALE_FRAMES"
  };

  localparam int STATE_DOWN   = 0;
  localparam int STATE_INIT   = 1;
  localparam int STATE_ACTIVE = 2;

  localparam int INT_UP    = 0;
  localparam int INT_RESET = 1;
  localparam int INT_RETRY = 2;
  localparam int INT_CELL  = 3;

  // --------------------------------------------------------------------------
  // Frame header
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [1:0] kind;
    logic [9:0] seq;
    logic [9:0] ack;
    logic       nak;
    logic       epoch;
    logic       echo;
    logic       seen;
    logic [5:0] reserved;
  } header_t;

  function automatic header_t decode_header(input logic [SIDE_W-1:0] side);
    return header_t'(side);
  endfunction

  function automatic string kind_name(input logic [1:0] kind);
    case (kind)
      KIND_IDLE: return "idle";
      KIND_DATA: return "data";
      KIND_INIT: return "init";
      default:   return "reserved";
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // CRC-32, one bit at a time, MSB first
  // --------------------------------------------------------------------------
  function automatic logic [31:0] crc_bits(input logic [31:0] crc, input logic [287:0] word,
                                           input int count);
    logic [31:0] value;
    logic        feedback;
    value = crc;
    for (int i = count - 1; i >= 0; i--) begin
      feedback = word[i] ^ value[31];
      value    = {value[30:0], 1'b0};
      if (feedback) value = value ^ CRC_POLY;
    end
    return value;
  endfunction

  // Beat 7 goes in with its sideband at zero
  function automatic logic [31:0] crc_beat(input logic [31:0] crc, input logic [SIDE_W-1:0] side,
                                           input logic [DATA_W-1:0] data, input bit last);
    return crc_bits(crc, {last ? 32'h0 : side, data}, 288);
  endfunction

  // Catalogue check value of CRC-32/BZIP2 over "123456789"
  function automatic bit crc_self_test();
    logic [31:0]  crc;
    byte unsigned text[9] = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    crc = 32'hFFFF_FFFF;
    foreach (text[i]) crc = crc_bits(crc, {280'h0, text[i]}, 8);
    return (~crc) == 32'hFC89_1918;
  endfunction

  // --------------------------------------------------------------------------
  // Cell contents
  // --------------------------------------------------------------------------
  // Every 32-bit word of a beat carries the stream, cell index and beat in
  // word 0 and a mix of them elsewhere, so that a lost, doubled, reordered or
  // altered beat never matches.
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [DATA_W-1:0] cell_beat(input int stream, input int unsigned index,
                                                  input int beat);
    logic [DATA_W-1:0] data;
    data[31:0]  = index;
    data[63:32] = {8'(stream), 4'(beat), 20'h5A5A5};
    for (int word = 2; word < DATA_W / 32; word++) begin
      data[word*32+:32] = mix(index * 32'd131 + 32'(stream) * 32'h0100_0193
                              + 32'(beat) * 32'd17 + 32'(word));
    end
    return data;
  endfunction

  // --------------------------------------------------------------------------
  // Shared run state
  // --------------------------------------------------------------------------
  localparam int MAX_CELLS = 65536;

  longint now = 0;
  longint accept_cycle[2][MAX_CELLS];
  longint frame_cycle[2][MAX_CELLS];

endpackage
