// ============================================================================
// mps_syn_vbm.sv : mps_vbm with flat ports for synthesis
// ============================================================================

module mps_syn_vbm
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  parameter  int NUM_CELLS = 512,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                                    clk,
  input  logic                                                    rst_n,
  input  logic        [             PHASE_W-1:0]                  slot_phase,
  input  logic        [                TS_W-1:0]                  slot_slot,
  input  logic        [cfg_width(NUM_PORTS)-1:0]                  cfg_bits,
  input  logic        [              PORT_W-1:0]                  port_id,
  input  logic                                                    cell_valid,
  output logic                                                    cell_ready,
  input  logic        [              BEAT_W-1:0]                  cell_data,
  output logic                                                    enq_valid,
  output logic        [              PORT_W-1:0]                  enq_output,
  output logic        [                TS_W-1:0]                  enq_head_ts,
  output logic                                                    deq_valid,
  output logic                                                    deq_null,
  output logic        [              PORT_W-1:0]                  deq_output,
  output logic        [                TS_W-1:0]                  deq_head_ts,
  output logic                                                    flush_valid,
  output logic        [              PORT_W-1:0]                  flush_output,
  output logic        [           NUM_PORTS-1:0][     ELIG_W-1:0] elig,
  input  logic        [           NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked,
  output logic        [         NUM_CLASSES-1:0]                  pfc_xoff,
  output logic                                                    stat_xoff_slot,
  input  grant_kind_e                                             grant_kind,
  input  logic        [              PORT_W-1:0]                  grant_output,
  input  logic                                                    grant_free,
  input  logic        [             CLASS_W-1:0]                  grant_mc_class,
  output logic        [         NUM_CLASSES-1:0]                  mchead_valid,
  output logic        [         NUM_CLASSES-1:0][  NUM_PORTS-1:0] mchead_fanout,
  output logic        [         NUM_CLASSES-1:0][       TS_W-1:0] mchead_ts,
  output logic                                                    stat_cell_enqueued,
  output logic        [         BUF_COUNT_W-1:0]                  stat_cells_held,
  output logic                                                    stat_cell_marked,
  output logic                                                    vbm_flushed,
  output logic                                                    term_request,
  output logic                                                    output_flushing,
  output logic                                                    lane_valid,
  output logic                                                    lane_sop,
  output logic        [              BEAT_W-1:0]                  lane_data
);

  mps_slot_if slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_cell_if cell_in ();
  mps_qevt_if #(.NUM_PORTS(NUM_PORTS)) qevt ();
  mps_grant_if #(.NUM_PORTS(NUM_PORTS)) grant ();
  mps_mchead_if #(.NUM_PORTS(NUM_PORTS)) mchead ();
  mps_stat_if stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port ();
  mps_pfc_if pfc ();
  mps_block_if #(.NUM_PORTS(NUM_PORTS)) block ();
  mps_lane_if lane ();

  assign block.blocked      = blocked;

  assign slot.phase         = slot_phase;
  assign slot.slot          = slot_slot;
  assign cell_in.valid      = cell_valid;
  assign cell_in.data       = cell_data;
  assign cell_ready         = cell_in.ready;
  assign enq_valid          = qevt.enq_valid;
  assign enq_output         = qevt.enq_output;
  assign enq_head_ts        = qevt.enq_head_ts;
  assign deq_valid          = qevt.deq_valid;
  assign deq_null           = qevt.deq_null;
  assign deq_output         = qevt.deq_output;
  assign deq_head_ts        = qevt.deq_head_ts;
  assign flush_valid        = qevt.flush_valid;
  assign flush_output       = qevt.flush_output;
  assign elig               = qevt.elig;
  assign pfc_xoff           = pfc.xoff;
  assign stat_xoff_slot     = stat.xoff_slot;
  assign grant.kind         = grant_kind;
  assign grant.output_port  = grant_output;
  assign grant.free         = grant_free;
  assign grant.mc_class     = grant_mc_class;
  assign mchead_valid       = mchead.valid;
  assign mchead_fanout      = mchead.fanout;
  assign mchead_ts          = mchead.ts;
  assign stat_cell_enqueued = stat.cell_enqueued;
  assign stat_cells_held    = stat.cells_held;
  assign stat_cell_marked   = stat.cell_marked;
  assign vbm_flushed        = port.vbm_flushed;
  assign term_request       = port.term_request;
  assign output_flushing    = port.output_flushing;
  assign lane_valid         = lane.valid;
  assign lane_sop           = lane.sop;
  assign lane_data          = lane.data;

  mps_syn_cfg #(
    .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
    .bits(cfg_bits),
    .cfg (cfg)
  );

  mps_vbm #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
  ) u_vbm (
    .clk    (clk),
    .rst_n  (rst_n),
    .slot   (slot),
    .cfg    (cfg),
    .port_id(port_id),
    .cell_in(cell_in),
    .qevt   (qevt),
    .grant  (grant),
    .mchead (mchead),
    .stat   (stat),
    .port   (port),
    .pfc    (pfc),
    .block  (block),
    .lane   (lane)
  );

endmodule
