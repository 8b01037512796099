// ============================================================================
// ing_flat_m23.sv : ingress with flat ports, design or M23 mutant
// ============================================================================

module ing_flat_m23
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 2,
  localparam int PORT_W = $clog2(NUM_PORTS)
) (
  input  logic                                       clk,
  input  logic                                       rst_n,
  input  logic [  PHASE_W-1:0]                       phase,
  input  logic [     TS_W-1:0]                       slot_count,
  input  logic [NUM_PORTS-1:0]                       input_enable,
  input  logic [NUM_PORTS-1:0]                       output_enable,
  input  logic [NUM_CLASSES-1:0][CLASS_WEIGHT_W-1:0] class_weight,
  input  weight_mode_e                               weight_mode,
  input  logic [     TS_W-1:0]                       age_threshold,
  input  logic [ WEIGHT_W-1:0]                       age_boost,
  input  logic [     TS_W-1:0]                       mc_age_threshold,
  input  logic [TIMEOUT_W-1:0]                       pack_timeout,
  input  logic [   SEED_W-1:0]                       rnd_seed,
  input  logic [   SEED_W-1:0]                       search_seed,
  input  logic                                       seed_load,
  input  logic [NUM_GROUPS-1:0][NUM_PORTS-1:0]       group_mask,
  input  logic [   PORT_W-1:0]                       port_id,
  input  logic                                       s_axis_tvalid,
  output logic                                       s_axis_tready,
  input  logic [   BEAT_W-1:0]                       s_axis_tdata,
  input  logic [   KEEP_W-1:0]                       s_axis_tkeep,
  input  logic                                       s_axis_tlast,
  input  logic [TUSER_IN_W-1:0]                      s_axis_tuser,
  input  logic                                       cell_ready,
  output logic                                       cell_valid,
  output logic [   BEAT_W-1:0]                       cell_data,
  output logic                                       rx_packet,
  output logic                                       rx_multicast,
  output logic [STAT_BYTES_W-1:0]                    rx_bytes,
  output logic                                       drop_dest,
  output logic                                       drop_format,
  output logic                                       drop_disabled,
  output logic                                       drop_group,
  output logic                                       ing_quiet
);

  // --------------------------------------------------------------------------
  // Interfaces
  // --------------------------------------------------------------------------
  mps_slot_if                          slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS))  cfg ();
  mps_cell_if                          cell_bus ();
  mps_stat_if                          stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state ();

  assign slot.phase           = phase;
  assign slot.slot            = slot_count;
  assign cfg.input_enable     = input_enable;
  assign cfg.output_enable    = output_enable;
  assign cfg.class_weight     = class_weight;
  assign cfg.weight_mode      = weight_mode;
  assign cfg.age_threshold    = age_threshold;
  assign cfg.age_boost        = age_boost;
  assign cfg.mc_age_threshold = mc_age_threshold;
  assign cfg.pack_timeout     = pack_timeout;
  assign cfg.rnd_seed         = rnd_seed;
  assign cfg.search_seed      = search_seed;
  assign cfg.seed_load        = seed_load;
  assign cfg.group_mask       = group_mask;
  assign cell_bus.ready       = cell_ready;

  assign cell_valid    = cell_bus.valid;
  assign cell_data     = cell_bus.data;
  assign rx_packet     = stat.rx_packet;
  assign rx_multicast  = stat.rx_multicast;
  assign rx_bytes      = stat.rx_bytes;
  assign drop_dest     = stat.drop_dest;
  assign drop_format   = stat.drop_format;
  assign drop_disabled = stat.drop_disabled;
  assign drop_group    = stat.drop_group;
  assign ing_quiet     = port_state.ing_quiet;

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
`ifdef M23_MUTANT
  mps_ing_mutant #(
`else
  mps_ing #(
`endif
    .NUM_PORTS (NUM_PORTS)
  ) u_ing (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot          (slot),
    .cfg           (cfg),
    .port_id       (port_id),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tkeep  (s_axis_tkeep),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tuser  (s_axis_tuser),
    .cell_out      (cell_bus),
    .stat          (stat),
    .port          (port_state)
  );

endmodule
