// ============================================================================
// mps_issue_if.sv : issued grants and output credit state from fill
// ============================================================================

// grant_valid and grant_output are the grants presented in phase 6.
// credit_nonzero follows the ledger and changes only at the end of phase 6.
interface mps_issue_if #(
  parameter int NUM_PORTS = 16
);
  localparam int PORT_W = $clog2(NUM_PORTS);

  logic [NUM_PORTS-1:0]             grant_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] grant_output;
  logic [NUM_PORTS-1:0]             credit_nonzero;

  modport fill(output grant_valid, output grant_output, output credit_nonzero);
  modport wgt(input grant_valid, input grant_output, input credit_nonzero);
  modport sel(input grant_valid, input grant_output);
endinterface
