// ============================================================================
// mps_port_if.sv : disable sequence status of one port
// ============================================================================

// Every status of a port is low while that port is active, so a value left
// from an earlier sequence can never complete a new one. output_flushing of
// buffer manager i is high while some inactive output j still has edge (i, j)
// to flush. term_request is a one-cycle
// pulse that the top level fans out to every egress.
interface mps_port_if #(
  parameter int NUM_PORTS = 16
);

  // Input side of port p
  logic                 ing_quiet;        // ingress discarding and holding no cell
  logic                 vbm_flushed;      // every queue flushed, every grant answered
  logic                 term_request;     // ask every egress to end source p

  // Buffer manager p, any output
  logic                 output_flushing;  // a flush for an inactive output is running

  // Output side of port p
  logic                 egr_quiet;        // terminations sent, FIFO empty
  logic [NUM_PORTS-1:0] term_pending;     // sources whose end is still queued here
  logic                 credit_full;      // credit counter of output p is 64

  modport ing(output ing_quiet);
  modport vbm(output vbm_flushed, output term_request, output output_flushing);
  modport egr(output egr_quiet, output term_pending);
  modport fill(output credit_full);
  modport csr(
    input ing_quiet,
    input vbm_flushed,
    input term_request,
    input output_flushing,
    input egr_quiet,
    input term_pending,
    input credit_full
  );
endinterface
