// ============================================================================
// mps_lane_if.sv : one 256-bit cell lane
// ============================================================================

// A cell is eight consecutive valid beats, sop marking beat 0.
interface mps_lane_if;
  import mps_pkg::*;

  logic              valid;
  logic              sop;
  logic [BEAT_W-1:0] data;

  modport src(output valid, output sop, output data);
  modport dst(input valid, input sop, input data);
endinterface
