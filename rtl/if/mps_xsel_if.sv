// ============================================================================
// mps_xsel_if.sv : crossbar selects, one per output
// ============================================================================

// Valid in phase 0 of the slot whose lane beats it steers.
interface mps_xsel_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;
  localparam int PORT_W = $clog2(NUM_PORTS);

  logic [NUM_PORTS-1:0]             valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] input_port;

  modport sched(output valid, output input_port);
  modport xbar(input valid, input input_port);
endinterface
