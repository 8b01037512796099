// ============================================================================
// mps_block_if.sv : slot copy of the blocked matrix
// ============================================================================

// blocked[o][c] is B(o, c) as the egress of output o formed it in phase 4.
// The copy changes only at the start of phase 6 and holds for the slot.
interface mps_block_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked;

  modport top(output blocked);
  modport unit(input blocked);
endinterface
