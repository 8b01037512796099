// ============================================================================
// mps_bfm_pkg.sv : packet descriptor, byte pattern, random source
// ============================================================================

package mps_bfm_pkg;

  localparam int NO_ERROR = -1;

  typedef struct {
    int unsigned length;
    logic [8:0]  user;
    int unsigned idle;
    int          error_beat;
    int unsigned index;
  } axis_packet_t;

  // Byte k of the packet with index n at input p. Odd bytes also carry the
  // index bits above 8, so that the first beats of two packets of one input
  // differ unless their indices are 65,536 or more apart; with 151 * index
  // alone, packets 256 apart began with the same bytes and the scoreboard
  // could take a packet for an older one that a disable had removed.
  function automatic logic [7:0] pattern_byte(input int unsigned port,
                                              input int unsigned index,
                                              input int unsigned k);
    int unsigned value;
    value = 73 * port + 151 * index + k + 59 * (k >> 8) + ((k % 2) * (index >> 8));
    return value[7:0];
  endfunction

  function automatic int unsigned beat_count(input int unsigned length);
    return (length + 31) / 32;
  endfunction

  // tkeep of the last beat of a packet of this length
  function automatic logic [31:0] last_keep(input int unsigned length);
    int unsigned bytes;
    bytes = length - 32 * (beat_count(length) - 1);
    return (bytes >= 32) ? 32'hFFFF_FFFF : ((32'd1 << bytes) - 32'd1);
  endfunction

  function automatic bit keep_is_contiguous(input logic [31:0] keep);
    return keep != 32'd0 && ((keep & (keep + 32'd1)) == 32'd0);
  endfunction

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------
  // A private xorshift keeps every stream identical in both simulators
  function automatic int unsigned random_step(input int unsigned state);
    int unsigned next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  function automatic int unsigned random_seed(input int unsigned seed,
                                              input int unsigned stream);
    int unsigned state;
    state = (seed * 32'h9E37_79B9) ^ (stream * 32'h85EB_CA6B) ^ 32'h2545_F491;
    if (state == 0) state = 1;
    return random_step(random_step(state));
  endfunction

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------
  function automatic logic [31:0] merge_strobe(input logic [31:0] old, input logic [31:0] data,
                                               input logic [3:0] strobe);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // Register addresses of the top
  localparam logic [15:0] ADDR_ID                = 16'h0000;
  localparam logic [15:0] ADDR_BUILD             = 16'h0004;
  localparam logic [15:0] ADDR_CONTROL           = 16'h0008;
  localparam logic [15:0] ADDR_WEIGHT_MODE       = 16'h000C;
  localparam logic [15:0] ADDR_CLASS_WEIGHT      = 16'h0010;
  localparam logic [15:0] ADDR_AGE_THRESHOLD     = 16'h0014;
  localparam logic [15:0] ADDR_AGE_BOOST         = 16'h0018;
  localparam logic [15:0] ADDR_MC_AGE_THRESHOLD  = 16'h001C;
  localparam logic [15:0] ADDR_PACK_TIMEOUT      = 16'h0020;
  localparam logic [15:0] ADDR_RND_SEED          = 16'h0024;
  localparam logic [15:0] ADDR_SEARCH_SEED       = 16'h0028;
  localparam logic [15:0] ADDR_INT_STATUS        = 16'h0030;
  localparam logic [15:0] ADDR_INT_ENABLE        = 16'h0034;
  localparam logic [15:0] ADDR_INPUT_ENABLE_LO   = 16'h0040;
  localparam logic [15:0] ADDR_INPUT_ENABLE_HI   = 16'h0044;
  localparam logic [15:0] ADDR_OUTPUT_ENABLE_LO  = 16'h0048;
  localparam logic [15:0] ADDR_OUTPUT_ENABLE_HI  = 16'h004C;
  localparam logic [15:0] ADDR_INPUT_ACTIVE_LO   = 16'h0050;
  localparam logic [15:0] ADDR_INPUT_ACTIVE_HI   = 16'h0054;
  localparam logic [15:0] ADDR_OUTPUT_ACTIVE_LO  = 16'h0058;
  localparam logic [15:0] ADDR_OUTPUT_ACTIVE_HI  = 16'h005C;
  localparam logic [15:0] ADDR_INPUT_DONE_LO     = 16'h0060;
  localparam logic [15:0] ADDR_INPUT_DONE_HI     = 16'h0064;
  localparam logic [15:0] ADDR_OUTPUT_DONE_LO    = 16'h0068;
  localparam logic [15:0] ADDR_OUTPUT_DONE_HI    = 16'h006C;
  localparam logic [15:0] ADDR_PAUSE_ENABLE_LO   = 16'h0070;
  localparam logic [15:0] ADDR_PAUSE_ENABLE_HI   = 16'h0074;
  localparam logic [15:0] ADDR_CLASS_LIMIT       = 16'h0078;
  localparam logic [15:0] ADDR_WATCHDOG_SLOTS    = 16'h007C;
  localparam logic [15:0] ADDR_XOFF_THRESHOLD    = 16'h0080;
  localparam logic [15:0] ADDR_XON_THRESHOLD     = 16'h0084;
  localparam logic [15:0] ADDR_MARK_ENABLE       = 16'h00A0;
  localparam logic [15:0] ADDR_MARK_SEED         = 16'h00A4;
  localparam logic [15:0] ADDR_MARK_QUEUE_LIMITS = 16'h00C0;
  localparam logic [15:0] ADDR_MARK_QUEUE_SLOPE  = 16'h00C4;
  localparam logic [15:0] ADDR_MARK_CLASS_LIMITS = 16'h00C8;
  localparam logic [15:0] ADDR_MARK_CLASS_SLOPE  = 16'h00CC;
  localparam logic [15:0] ADDR_STATISTICS        = 16'h0100;
  localparam logic [15:0] ADDR_PAUSE_STATUS      = 16'h0600;
  localparam logic [15:0] ADDR_XOFF_STATUS       = 16'h0620;
  localparam logic [15:0] ADDR_WATCHDOG_STATUS   = 16'h0640;
  localparam logic [15:0] ADDR_GROUP             = 16'h0800;
  localparam logic [15:0] ADDR_EXTENDED          = 16'h1000;
  localparam logic [15:0] ADDR_PFC_STATISTICS    = 16'h2000;
  localparam logic [15:0] ADDR_MARK_STATISTICS   = 16'h2400;

endpackage
