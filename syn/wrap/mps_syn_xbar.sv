// ============================================================================
// mps_syn_xbar.sv : mps_xbar with flat ports for synthesis
// ============================================================================

module mps_syn_xbar
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic [  PHASE_W-1:0]             slot_phase,
  input  logic [     TS_W-1:0]             slot_slot,
  input  logic [NUM_PORTS-1:0]             select_valid,
  input  logic [NUM_PORTS-1:0][PORT_W-1:0] select_input,
  input  logic [NUM_PORTS-1:0]             in_valid,
  input  logic [NUM_PORTS-1:0]             in_sop,
  input  logic [NUM_PORTS-1:0][BEAT_W-1:0] in_data,
  output logic [NUM_PORTS-1:0]             out_valid,
  output logic [NUM_PORTS-1:0]             out_sop,
  output logic [NUM_PORTS-1:0][BEAT_W-1:0] out_data
);

  mps_slot_if slot ();
  mps_xsel_if #(.NUM_PORTS(NUM_PORTS)) xsel ();
  mps_lane_if lane_in[NUM_PORTS] ();
  mps_lane_if lane_out[NUM_PORTS] ();

  assign slot.phase      = slot_phase;
  assign slot.slot       = slot_slot;
  assign xsel.valid      = select_valid;
  assign xsel.input_port = select_input;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign lane_in[port].valid = in_valid[port];
    assign lane_in[port].sop   = in_sop[port];
    assign lane_in[port].data  = in_data[port];
    assign out_valid[port]     = lane_out[port].valid;
    assign out_sop[port]       = lane_out[port].sop;
    assign out_data[port]      = lane_out[port].data;
  end

  mps_xbar #(
    .NUM_PORTS(NUM_PORTS)
  ) u_xbar (
    .clk     (clk),
    .rst_n   (rst_n),
    .slot    (slot),
    .xsel    (xsel),
    .lane_in (lane_in),
    .lane_out(lane_out)
  );

endmodule
