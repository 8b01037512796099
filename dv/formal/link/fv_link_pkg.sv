// ============================================================================
// fv_link_pkg.sv : cell format of the link proofs
// ============================================================================

package fv_link_pkg;

  localparam int DATA_W = 256;
  localparam int SIDE_W = 32;
  localparam int BEATS  = 8;
  localparam int BEAT_W = 3;

  // --------------------------------------------------------------------------
  // Cell beats
  // --------------------------------------------------------------------------
  // Beat b of a cell with tag t carries t in its low bits and in bit 255 and b
  // above the tag. Every other bit is zero, which lets the RAM model of the
  // proofs keep only the bits listed by kept_bit.
  localparam int TAG_W    = 2;
  localparam int KEEP_LOW = TAG_W + BEAT_W;

  function automatic logic [DATA_W-1:0] cell_beat(input logic [BEAT_W-1:0] beat,
                                                  input logic [TAG_W-1:0] tag);
    logic [DATA_W-1:0] data;
    data                      = '0;
    data[TAG_W-1:0]           = tag;
    data[KEEP_LOW-1:TAG_W]    = beat;
    data[DATA_W-1]            = tag[0];
    return data;
  endfunction

  function automatic logic [TAG_W-1:0] beat_tag(input logic [DATA_W-1:0] data);
    return data[TAG_W-1:0];
  endfunction

  // Cell bits of a beat and a flag for any other bit set
  localparam int KEEP_W = KEEP_LOW + 2;

  function automatic logic [KEEP_W-1:0] beat_bits(input logic [DATA_W-1:0] data);
    return {|data[DATA_W-2:KEEP_LOW], data[DATA_W-1], data[KEEP_LOW-1:0]};
  endfunction

  // A RAM bit is kept when it can hold a cell bit or lies above the cell
  // data in a wider word
  function automatic logic kept_bit(input int index, input int width);
    int tail;
    tail = width % DATA_W;
    if (tail != 0 && index >= width - tail) begin
      return 1'b1;
    end
    return (index % DATA_W) < KEEP_LOW || (index % DATA_W) == DATA_W - 1;
  endfunction

  // --------------------------------------------------------------------------
  // Frame header on beat 0
  // --------------------------------------------------------------------------
  localparam logic [1:0] KIND_IDLE = 2'd0;
  localparam logic [1:0] KIND_DATA = 2'd1;
  localparam logic [1:0] KIND_INIT = 2'd2;
  localparam logic [1:0] KIND_RSVD = 2'd3;

  function automatic logic [1:0] side_kind(input logic [SIDE_W-1:0] side);
    return side[31:30];
  endfunction

  function automatic logic [9:0] side_seq(input logic [SIDE_W-1:0] side);
    return side[29:20];
  endfunction

  function automatic logic [9:0] side_ack(input logic [SIDE_W-1:0] side);
    return side[19:10];
  endfunction

  function automatic logic side_nak(input logic [SIDE_W-1:0] side);
    return side[9];
  endfunction

  function automatic logic side_echo(input logic [SIDE_W-1:0] side);
    return side[7];
  endfunction

  function automatic logic side_seen(input logic [SIDE_W-1:0] side);
    return side[6];
  endfunction

  // --------------------------------------------------------------------------
  // Frame CRC
  // --------------------------------------------------------------------------
  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  function automatic logic [31:0] crc_beat(input logic [31:0] crc,
                                           input logic [SIDE_W+DATA_W-1:0] word);
    logic [31:0] next;
    logic        feedback;
    next = crc;
    for (int i = SIDE_W + DATA_W - 1; i >= 0; i--) begin
      feedback = next[31] ^ word[i];
      next     = {next[30:0], 1'b0} ^ (feedback ? CRC_POLY : 32'h0);
    end
    return next;
  endfunction

endpackage
