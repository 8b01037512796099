// ============================================================================
// fv_seq_cut.sv : sequencer and realigner with free outputs, proofs only
// ============================================================================

// Cells leave the buffer and return their credits in the loader, the lists
// and the credit counter, which never wait for the byte stream. The
// sequencer and the realigner are therefore cut: their outputs are left
// undriven and the proof script makes them free in every cycle, so the proof
// holds whatever order and timing they take cells in.
module mps_egr_seq
  import mps_pkg::*;
  import mps_egr_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 out_active,
  input  logic         [NUM_PORTS-1:0]         term_request,
  input  logic         [NUM_PORTS-1:0]         source_clear,
  output logic         [NUM_PORTS-1:0]         term_open,
  output logic                                 start_count,
  output logic         [   PORT_W-1:0]         start_source,
  input  logic         [   HELD_W-1:0]         out_held,
  input  logic                                 out_pop,
  output logic         [NUM_PORTS-1:0]         term_pending,
  output logic                                 ends_done,
  input  logic                                 next_hdr_ok,
  input  logic                                 next_loaded,
  input  cell_header_t                         next_hdr,
  output logic                                 next_buffer,
  output logic                                 next_take,
  output logic                                 release_now,
  output logic                                 release_buffer,
  input  logic         [                  1:0] fin_pending,
  input  logic                                 issue_ok,
  output logic                                 beat_issue,
  output logic                                 op_valid,
  output egr_op_t                              op,
  output logic         [      RESIDUE_W-1:0]   ctx_residue,
  input  logic                                 ctx_wen,
  input  logic         [      CTX_MAX_W-1:0]   ctx_widx,
  input  logic         [     CTX_DATA_W-1:0]   ctx_wdata
);

  logic unused;

  assign unused = ^{clk, rst_n, out_active, term_request, source_clear, out_held, out_pop,
                    next_hdr_ok, next_loaded, next_hdr, fin_pending, issue_ok, ctx_wen, ctx_widx,
                    ctx_wdata};

endmodule

module mps_egr_align
  import mps_pkg::*;
  import mps_egr_pkg::*;
(
  input  logic                                                    clk,
  input  logic                                                    rst_n,
  input  logic                                                    op_valid,
  input  egr_op_t                                                 op,
  input  logic    [          1:0][BEATS_PER_CELL-1:0][BEAT_W-1:0] cells,
  input  logic    [RESIDUE_W-1:0]                                 ctx_residue,
  output logic    [          1:0]                                 fin_pending,
  output logic                                                    beat_valid,
  output logic    [BEAT_W-1:0]                                    beat_data,
  output logic    [KEEP_W-1:0]                                    beat_keep,
  output logic                                                    beat_last,
  output logic                                                    beat_error,
  output logic                                                    beat_ce,
  output logic                                                    beat_first,
  output logic    [ TID_W-1:0]                                    beat_tid,
  output logic                                                    ctx_wen,
  output logic    [CTX_MAX_W-1:0]                                 ctx_widx,
  output logic    [CTX_DATA_W-1:0]                                ctx_wdata
);

  logic unused;

  assign unused = ^{clk, rst_n, op_valid, op, cells, ctx_residue};

endmodule
