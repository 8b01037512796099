// ============================================================================
// mps_pkg.sv : shared constants, cell header and types
// ============================================================================

package mps_pkg;

  // --------------------------------------------------------------------------
  // Fixed architecture constants
  // --------------------------------------------------------------------------
  localparam int NUM_CLASSES = 4;
  localparam int CLASS_W = 2;
  localparam int SLOT_CYCLES = 8;
  localparam int PHASE_W = 3;
  localparam int MAX_PORTS = 64;
  localparam int PORT_FIELD_W = 8;
  localparam int GROUP_W = 6;
  localparam int BEAT_W = 256;
  localparam int BEAT_BYTES = 32;
  localparam int KEEP_W = 32;
  localparam int BEATS_PER_CELL = 8;
  localparam int BEAT_IDX_W = 3;
  localparam int CELL_BYTES = 256;
  localparam int HEADER_BYTES = 16;
  localparam int HEADER_W = 128;
  localparam int PAYLOAD_BYTES = 240;
  localparam int BYTE_COUNT_W = 8;
  localparam int MAX_ENDS = 4;
  localparam int END_COUNT_W = 3;
  localparam int WEIGHT_W = 8;
  localparam int TS_W = 16;
  localparam int EGR_FIFO_CELLS = 64;
  localparam int CREDIT_W = 7;
  localparam int CLASS_WEIGHT_W = 4;
  localparam int TIMEOUT_W = 16;
  localparam int SEED_W = 32;
  localparam int NUM_GROUPS = 64;

  // Priority flow control
  localparam int ELIG_W = 2;  // eligible count e of one edge, 0 to ELIG_MAX
  localparam int ELIG_MAX = 3;
  localparam int CLASS_LIMIT_W = 7;  // egress cells of one class, 0 to 64
  localparam int THRESHOLD_W = 11;  // buffer cells of one class, 0 to 1,024
  localparam int WATCHDOG_W = 16;

  // Congestion marking
  localparam int MARK_DEPTH_W = 11;  // queue or class depth, 0 to 1,024
  localparam int MARK_SLOPE_W = 16;
  localparam int MARK_LFSR_W = 16;
  localparam int MARK_PRODUCT_W = MARK_DEPTH_W + MARK_SLOPE_W;
  localparam logic [MARK_LFSR_W-1:0] MARK_SEED_STRIDE = 16'h9E37;  // seed offset per input
  localparam logic [MARK_LFSR_W-1:0] MARK_SEED_RESET = 16'hACE1;

  // Statistics event widths
  localparam int STAT_BYTES_W = 6;  // bytes of one beat, 0 to 32
  localparam int BUF_COUNT_W = 11;  // cells held by one buffer manager, 0 to 1,024
  localparam int FIFO_COUNT_W = 7;  // cells in one egress FIFO, 0 to 64

  // s_axis_tuser, sampled on the first beat of a packet
  localparam int TUSER_IN_W = 9;
  localparam int TUSER_DEST_LSB = 0;
  localparam int TUSER_CLASS_LSB = 6;
  localparam int TUSER_MCAST_BIT = 8;

  // m_axis_tid = {cell type is multicast, class, source port}
  localparam int TID_W = 9;
  localparam int TUSER_OUT_W = 2;
  localparam int TUSER_ERROR_BIT = 0;  // with tlast, packet ends in error
  localparam int TUSER_MARK_BIT = 1;  // every beat of a marked packet

  // Slot phases of the per-slot transfers
  localparam logic [PHASE_W-1:0] PHASE_CELL_START = 3'd0;  // ingress to buffer manager handshake
  localparam logic [PHASE_W-1:0] PHASE_EVENT = 3'd6;  // queue events, grants, credit fold
  localparam logic [PHASE_W-1:0] PHASE_SNAPSHOT   = 3'd7;  // weights computed, snapshot loads at its end
  localparam logic [PHASE_W-1:0] PHASE_SELECT = 3'd0;  // crossbar select with the first beat
  localparam logic [PHASE_W-1:0] PHASE_BLOCK = 3'd6;  // slot copy of the blocked matrix changes

  // Pipeline latency of mps_xbar from lane beat in to lane beat out
  localparam int XBAR_LATENCY = 2;

  // --------------------------------------------------------------------------
  // Cell header, bytes 0 to 15 of beat 0 (bit 0 is bit 0 of tdata)
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CELL_NULL      = 2'd0,
    CELL_UNICAST   = 2'd1,
    CELL_MULTICAST = 2'd2,
    CELL_RESERVED  = 2'd3
  } cell_type_e;

  typedef struct packed {
    logic [55:0]              reserved_high;  // [127:72]
    logic [MAX_ENDS-1:0][7:0] end_offset;     // [71:40], end e at [47+8e:40+8e]
    logic [MAX_ENDS-1:0]      end_error;      // [39:36]
    logic                     reserved_end;   // [35]
    logic [END_COUNT_W-1:0]   end_count;      // [34:32]
    logic [BYTE_COUNT_W-1:0]  byte_count;     // [31:24]
    logic [PORT_FIELD_W-1:0]  dest;           // [23:16] output port or group
    logic [PORT_FIELD_W-1:0]  source;         // [15:8]
    logic [1:0]               reserved_low;   // [7:6]
    logic                     ce;             // [5] congestion experienced
    logic                     cont;           // [4]
    logic [CLASS_W-1:0]       cls;            // [3:2]
    cell_type_e               cell_type;      // [1:0]
  } cell_header_t;

  // --------------------------------------------------------------------------
  // Weight modes
  // --------------------------------------------------------------------------
  typedef enum logic {
    WEIGHT_QUEUE_LENGTH = 1'b0,
    WEIGHT_AGE          = 1'b1
  } weight_mode_e;

  // --------------------------------------------------------------------------
  // Grant kinds from mps_fill to mps_vbm
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    GRANT_NONE      = 2'd0,
    GRANT_UNICAST   = 2'd1,
    GRANT_MULTICAST = 2'd2,
    GRANT_RELEASE   = 2'd3
  } grant_kind_e;

  // --------------------------------------------------------------------------
  // Weight compression, shared by both weight modes
  // --------------------------------------------------------------------------
  localparam int COMPRESS_IN_W = 16;

  function automatic logic [WEIGHT_W-1:0] compress(input logic [COMPRESS_IN_W-1:0] value);
    logic [COMPRESS_IN_W-1:0] offset;
    if (value < 16'd64) begin
      compress = value[7:0];
    end else if (value < 16'd192) begin
      offset   = value - 16'd64;
      compress = 8'd64 + 8'(offset >> 1);
    end else if (value < 16'd448) begin
      offset   = value - 16'd192;
      compress = 8'd128 + 8'(offset >> 2);
    end else if (value < 16'd960) begin
      offset   = value - 16'd448;
      compress = 8'd192 + 8'(offset >> 3);
    end else begin
      compress = 8'd255;
    end
  endfunction

  function automatic logic [WEIGHT_W-1:0] add_saturate(input logic [WEIGHT_W-1:0] a,
                                                       input logic [WEIGHT_W-1:0] b);
    logic [WEIGHT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    add_saturate = sum[WEIGHT_W] ? {WEIGHT_W{1'b1}} : sum[WEIGHT_W-1:0];
  endfunction

endpackage
