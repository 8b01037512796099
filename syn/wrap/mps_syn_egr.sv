// ============================================================================
// mps_syn_egr.sv : mps_egr with flat ports for synthesis
// ============================================================================

module mps_syn_egr
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic [             PHASE_W-1:0] slot_phase,
  input  logic [                TS_W-1:0] slot_slot,
  input  logic [cfg_width(NUM_PORTS)-1:0] cfg_bits,
  input  logic [              PORT_W-1:0] port_id,
  input  logic                            lane_valid,
  input  logic                            lane_sop,
  input  logic [              BEAT_W-1:0] lane_data,
  output logic                            credit_ret,
  output logic                            stat_tx_packet,
  output logic                            stat_tx_error,
  output logic                            stat_tx_multicast,
  output logic [        STAT_BYTES_W-1:0] stat_tx_bytes,
  output logic                            stat_null_cell,
  output logic [        FIFO_COUNT_W-1:0] stat_fifo_level,
  output logic                            stat_paused_slot,
  output logic                            stat_tx_marked,
  input  logic [         NUM_CLASSES-1:0] pfc_pause,
  output logic [         NUM_CLASSES-1:0] pfc_blocked,
  output logic [         NUM_CLASSES-1:0] pfc_paused,
  output logic [         NUM_CLASSES-1:0] pfc_watchdog,
  output logic                            egr_quiet,
  output logic [           NUM_PORTS-1:0] term_pending,
  input  logic [           NUM_PORTS-1:0] term_request,
  output logic                            m_axis_tvalid,
  input  logic                            m_axis_tready,
  output logic [              BEAT_W-1:0] m_axis_tdata,
  output logic [              KEEP_W-1:0] m_axis_tkeep,
  output logic                            m_axis_tlast,
  output logic [               TID_W-1:0] m_axis_tid,
  output logic [         TUSER_OUT_W-1:0] m_axis_tuser
);

  mps_slot_if slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_lane_if lane ();
  mps_credit_if credit ();
  mps_stat_if stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port ();
  mps_pfc_if pfc ();

  assign pfc.pause         = pfc_pause;
  assign pfc_blocked       = pfc.blocked;
  assign pfc_paused        = pfc.paused;
  assign pfc_watchdog      = pfc.watchdog;
  assign stat_paused_slot  = stat.paused_slot;

  assign slot.phase        = slot_phase;
  assign slot.slot         = slot_slot;
  assign lane.valid        = lane_valid;
  assign lane.sop          = lane_sop;
  assign lane.data         = lane_data;
  assign credit_ret        = credit.ret;
  assign stat_tx_packet    = stat.tx_packet;
  assign stat_tx_error     = stat.tx_error;
  assign stat_tx_multicast = stat.tx_multicast;
  assign stat_tx_bytes     = stat.tx_bytes;
  assign stat_null_cell    = stat.null_cell;
  assign stat_fifo_level   = stat.fifo_level;
  assign stat_tx_marked    = stat.tx_marked;
  assign egr_quiet         = port.egr_quiet;
  assign term_pending      = port.term_pending;

  mps_syn_cfg #(
    .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
    .bits(cfg_bits),
    .cfg (cfg)
  );

  mps_egr #(
    .NUM_PORTS(NUM_PORTS)
  ) u_egr (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot         (slot),
    .cfg          (cfg),
    .port_id      (port_id),
    .lane         (lane),
    .credit       (credit),
    .stat         (stat),
    .port         (port),
    .pfc          (pfc),
    .term_request (term_request),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tuser (m_axis_tuser)
  );

endmodule
