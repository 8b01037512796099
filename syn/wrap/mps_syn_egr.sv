// ============================================================================
// mps_syn_egr.sv : mps_egr with flat ports for synthesis
// ============================================================================

module mps_syn_egr
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter int NUM_PORTS = 16
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic [             PHASE_W-1:0] slot_phase,
  input  logic [                TS_W-1:0] slot_slot,
  input  logic [cfg_width(NUM_PORTS)-1:0] cfg_bits,
  input  logic                            lane_valid,
  input  logic                            lane_sop,
  input  logic [              BEAT_W-1:0] lane_data,
  output logic                            credit_ret,
  output logic [              STAT_W-1:0] stat_bits,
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

  assign slot.phase = slot_phase;
  assign slot.slot  = slot_slot;
  assign lane.valid = lane_valid;
  assign lane.sop   = lane_sop;
  assign lane.data  = lane_data;
  assign credit_ret = credit.ret;
  assign stat_bits  = {5'b00000, stat.tx_packet, stat.tx_error};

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
    .lane         (lane),
    .credit       (credit),
    .stat         (stat),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tuser (m_axis_tuser)
  );

endmodule
