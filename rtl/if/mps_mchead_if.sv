// ============================================================================
// mps_mchead_if.sv : multicast heads from buffer manager to fill
// ============================================================================

// One head per class. The fields change only at the end of phase 6. A head
// that leaves by a grant with free set or by a release grant is replaced at
// that same update by the next cell of its class queue. fanout was latched
// when the cell became the head of its class.
interface mps_mchead_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;

  logic [NUM_CLASSES-1:0]                valid;
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] fanout;
  logic [NUM_CLASSES-1:0][     TS_W-1:0] ts;

  modport vbm(output valid, output fanout, output ts);
  modport sched(input valid, input fanout, input ts);
endinterface
