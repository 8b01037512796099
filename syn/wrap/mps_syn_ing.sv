// ============================================================================
// mps_syn_ing.sv : mps_ing with flat ports for synthesis
// ============================================================================

module mps_syn_ing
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
  input  logic                            s_axis_tvalid,
  output logic                            s_axis_tready,
  input  logic [              BEAT_W-1:0] s_axis_tdata,
  input  logic [              KEEP_W-1:0] s_axis_tkeep,
  input  logic                            s_axis_tlast,
  input  logic [          TUSER_IN_W-1:0] s_axis_tuser,
  output logic                            cell_valid,
  input  logic                            cell_ready,
  output logic [              BEAT_W-1:0] cell_data,
  output logic                            stat_rx_packet,
  output logic                            stat_rx_multicast,
  output logic [        STAT_BYTES_W-1:0] stat_rx_bytes,
  output logic                            stat_drop_dest,
  output logic                            stat_drop_format,
  output logic                            stat_drop_disabled,
  output logic                            stat_drop_group,
  output logic                            ing_quiet
);

  mps_slot_if slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_cell_if cell_out ();
  mps_stat_if stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port ();

  assign slot.phase         = slot_phase;
  assign slot.slot          = slot_slot;
  assign cell_valid         = cell_out.valid;
  assign cell_data          = cell_out.data;
  assign cell_out.ready     = cell_ready;
  assign stat_rx_packet     = stat.rx_packet;
  assign stat_rx_multicast  = stat.rx_multicast;
  assign stat_rx_bytes      = stat.rx_bytes;
  assign stat_drop_dest     = stat.drop_dest;
  assign stat_drop_format   = stat.drop_format;
  assign stat_drop_disabled = stat.drop_disabled;
  assign stat_drop_group    = stat.drop_group;
  assign ing_quiet          = port.ing_quiet;

  mps_syn_cfg #(
    .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
    .bits(cfg_bits),
    .cfg (cfg)
  );

  mps_ing #(
    .NUM_PORTS(NUM_PORTS)
  ) u_ing (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot         (slot),
    .cfg          (cfg),
    .port_id      (port_id),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .cell_out     (cell_out),
    .stat         (stat),
    .port         (port)
  );

endmodule
