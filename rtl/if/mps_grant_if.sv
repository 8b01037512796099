// ============================================================================
// mps_grant_if.sv : per-input grant from fill to buffer manager
// ============================================================================

// A grant is valid in phase 6 when kind is not GRANT_NONE. output_port names
// the output of a unicast grant. mc_class names the multicast head that a
// multicast or release grant applies to. free is set on the multicast grant
// whose copies empty the head's residual, so the head cell is freed once read.
// A release grant frees the head without reading it.
interface mps_grant_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;
  localparam int PORT_W = $clog2(NUM_PORTS);

  grant_kind_e               kind;
  logic        [ PORT_W-1:0] output_port;
  logic        [CLASS_W-1:0] mc_class;
  logic                      free;

  modport sched(output kind, output output_port, output mc_class, output free);
  modport vbm(input kind, input output_port, input mc_class, input free);
endinterface
