// ============================================================================
// mps_match_if.sv : one full permutation of inputs to outputs
// ============================================================================

// perm[i] is the output of input i, valid in the cycle valid is high.
interface mps_match_if #(
  parameter int NUM_PORTS = 16
);
  localparam int PORT_W = $clog2(NUM_PORTS);

  logic                             valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] perm;

  modport src(output valid, output perm);
  modport dst(input valid, input perm);
endinterface
