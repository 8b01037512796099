// ============================================================================
// mps_grant_if.sv : per-input grant from fill to buffer manager
// ============================================================================

// A grant is valid in phase 6 when kind is not GRANT_NONE. output_port names
// the output of a unicast grant. free is set on the multicast grant whose
// copies empty the head's residual, so the head cell is freed once read. A
// release grant frees the multicast head without reading it.
interface mps_grant_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;
  localparam int PORT_W = $clog2(NUM_PORTS);

  grant_kind_e              kind;
  logic        [PORT_W-1:0] output_port;
  logic                     free;

  modport sched(output kind, output output_port, output free);
  modport vbm(input kind, input output_port, input free);
endinterface
