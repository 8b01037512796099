// ============================================================================
// mps_snap_if.sv : weight snapshot and edge availability
// ============================================================================

// weight holds snapshot k throughout slot k. avail_nonzero follows the ledger
// and changes only at the end of phase 6.
interface mps_snap_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               avail_nonzero;

  modport wgt(output weight, output avail_nonzero);
  modport sel(input weight);
  modport fill(input avail_nonzero);
endinterface
