// ============================================================================
// mps_egr_pkg.sv : egress sequencer operation
// ============================================================================

package mps_egr_pkg;
  import mps_pkg::*;

  localparam int CTX_MAX_W = 9;
  localparam int WINDOW_W = 9;
  localparam int RESIDUE_MAX = BEAT_BYTES - 1;
  localparam int RESIDUE_W = RESIDUE_MAX * 8;
  localparam int COUNT_W = 6;
  localparam int PREFIX_W = 5;
  localparam int HELD_W = 3;

  // Context word: packet has sent a beat, congestion mark, residue length and
  // residue bytes
  localparam int CTX_CE_BIT = PREFIX_W + RESIDUE_W;
  localparam int CTX_STARTED_BIT = CTX_CE_BIT + 1;
  localparam int CTX_DATA_W = CTX_STARTED_BIT + 1;

  // One operation of the sequencer. Windows are byte indices into the cell
  // extended by one empty beat below beat 0, so a window may start up to 31
  // bytes ahead of the first payload byte when a residue fills its front.
  typedef struct packed {
    logic                 release_cell;
    logic                 buffer;
    logic                 beat;
    logic [WINDOW_W-1:0]  window;
    logic [PREFIX_W-1:0]  prefix;
    logic                 res_bypass;
    logic [COUNT_W-1:0]   count;
    logic                 last;
    logic                 error;
    logic                 ce;
    logic                 first;
    logic [TID_W-1:0]     tid;
    logic                 fin;
    logic                 fin_tail;
    logic [WINDOW_W-1:0]  tail_window;
    logic [PREFIX_W-1:0]  fin_count;
    logic                 fin_ce;
    logic                 fin_started;
    logic [CTX_MAX_W-1:0] ctx;
  } egr_op_t;

endpackage
