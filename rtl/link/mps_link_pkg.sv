// ============================================================================
// mps_link_pkg.sv : cell link constants, frame fields and registers
// ============================================================================

package mps_link_pkg;

  // --------------------------------------------------------------------------
  // Beats and frames
  // --------------------------------------------------------------------------
  localparam int LINK_DATA_W = 256;
  localparam int LINK_SIDE_W = 32;
  localparam int LINK_BEAT_W = LINK_DATA_W + LINK_SIDE_W;
  localparam int LINK_BEATS = 8;
  localparam int LINK_BEAT_IDX_W = 3;
  localparam int LINK_SEQ_W = 10;
  localparam int LINK_CREDIT_W = 10;
  localparam int LINK_CRC_W = 32;
  localparam int LINK_TIMER_W = 16;
  localparam int LINK_LIMIT_W = 8;
  localparam int LINK_COUNTER_W = 32;

  // CRC-32, polynomial 0x04C11DB7, MSB first, no reflection
  localparam logic [LINK_CRC_W-1:0] LINK_CRC_POLY = 32'h04C1_1DB7;
  localparam logic [LINK_CRC_W-1:0] LINK_CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [LINK_CRC_W-1:0] LINK_CRC_XOR = 32'hFFFF_FFFF;

  typedef logic [LINK_SEQ_W-1:0] link_seq_t;
  typedef logic [LINK_CREDIT_W-1:0] link_credit_t;

  // --------------------------------------------------------------------------
  // Frame types and link states
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FRAME_IDLE     = 2'd0,
    FRAME_DATA     = 2'd1,
    FRAME_INIT     = 2'd2,
    FRAME_RESERVED = 2'd3
  } link_frame_t;

  typedef enum logic [1:0] {
    LINK_DOWN   = 2'd0,
    LINK_INIT   = 2'd1,
    LINK_ACTIVE = 2'd2
  } link_state_t;

  // --------------------------------------------------------------------------
  // Sideband fields
  // --------------------------------------------------------------------------
  // Beat 0 carries the frame header, beat 1 the credit count, beat 7 the CRC.
  // Beats 2 to 6 and every unused field are sent as zeros and ignored.
  typedef struct packed {
    link_frame_t kind;      // 31:30
    link_seq_t   seq;       // 29:20, data frames
    link_seq_t   ack;       // 19:10, data and idle frames
    logic        nak;       // 9, data and idle frames
    logic        epoch;     // 8, every frame
    logic        echo;      // 7, data and idle frames, init frames with seen
    logic        seen;      // 6, init frames
    logic [5:0]  reserved;  // 5:0
  } link_header_t;

  typedef struct packed {
    link_credit_t credit;    // 31:22, every frame
    logic [21:0]  reserved;  // 21:0
  } link_credit_side_t;

  // Fields of one frame as the units exchange them
  typedef struct packed {
    link_frame_t  kind;
    link_seq_t    seq;
    link_seq_t    ack;
    logic         nak;
    logic         epoch;
    logic         echo;
    logic         seen;
    link_credit_t credit;
  } link_fields_t;

  function automatic logic [LINK_SIDE_W-1:0] side_of_header(input link_fields_t fields);
    link_header_t header;
    header.kind     = fields.kind;
    header.seq      = fields.seq;
    header.ack      = fields.ack;
    header.nak      = fields.nak;
    header.epoch    = fields.epoch;
    header.echo     = fields.echo;
    header.seen     = fields.seen;
    header.reserved = '0;
    return header;
  endfunction

  function automatic logic [LINK_SIDE_W-1:0] side_of_credit(input link_fields_t fields);
    link_credit_side_t side;
    side.credit   = fields.credit;
    side.reserved = '0;
    return side;
  endfunction

  // Fields from the sidebands of beats 0 and 1
  function automatic link_fields_t fields_of_sides(input logic [LINK_SIDE_W-1:0] side0,
                                                   input logic [LINK_SIDE_W-1:0] side1);
    link_header_t      header;
    link_credit_side_t credit_side;
    link_fields_t      fields;
    header             = side0;
    credit_side        = side1;
    fields.kind        = header.kind;
    fields.seq         = header.seq;
    fields.ack         = header.ack;
    fields.nak         = header.nak;
    fields.epoch       = header.epoch;
    fields.echo        = header.echo;
    fields.seen        = header.seen;
    fields.credit      = credit_side.credit;
    return fields;
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  localparam int LINK_ADDR_W = 12;

  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_CONTROL = 12'h000;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_REPLAY_TIMER = 12'h004;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_RETRY_LIMIT = 12'h008;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_LOSS_TIME = 12'h00C;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_HOLDOFF = 12'h010;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_STATUS = 12'h014;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_INT_STATUS = 12'h018;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_INT_ENABLE = 12'h01C;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_PARAMS = 12'h020;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_COUNTERS = 12'h040;

  localparam logic [LINK_TIMER_W-1:0] LINK_REPLAY_TIMER_RESET = 16'd2048;
  localparam logic [LINK_TIMER_W-1:0] LINK_REPLAY_TIMER_MIN = 16'd64;
  localparam logic [LINK_LIMIT_W-1:0] LINK_RETRY_LIMIT_RESET = 8'd8;
  localparam logic [LINK_TIMER_W-1:0] LINK_LOSS_TIME_RESET = 16'd1024;
  localparam logic [LINK_TIMER_W-1:0] LINK_HOLDOFF_RESET = 16'd4096;

  // Interrupt bits of INT_STATUS and INT_ENABLE
  localparam int LINK_INT_W = 4;
  localparam int LINK_INT_UP = 0;
  localparam int LINK_INT_RESET = 1;
  localparam int LINK_INT_RETRY = 2;
  localparam int LINK_INT_CELL = 3;

  // Counters, in address order from LINK_ADDR_COUNTERS
  typedef enum int {
    CNT_FRAMES_SENT      = 0,
    CNT_FRAMES_RECEIVED  = 1,
    CNT_DATA_SENT        = 2,
    CNT_DATA_REPLAYED    = 3,
    CNT_CRC_ERRORS       = 4,
    CNT_FRAME_ERRORS     = 5,
    CNT_SEQ_ERRORS       = 6,
    CNT_DUPLICATES       = 7,
    CNT_NAKS_SENT        = 8,
    CNT_NAKS_RECEIVED    = 9,
    CNT_TIMER_EXPIRIES   = 10,
    CNT_LINK_RESETS      = 11,
    CNT_CELLS_DISCARDED  = 12,
    CNT_CELLS_ACCEPTED   = 13,
    CNT_CELLS_DELIVERED  = 14,
    CNT_STALE_FRAMES     = 15
  } link_counter_t;

  localparam int LINK_NUM_COUNTERS = 16;

endpackage
