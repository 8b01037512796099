// ============================================================================
// mps_grant_if.sv : per-input grant from fill to buffer manager
// ============================================================================

// A grant is valid in phase 6 when kind is not GRANT_NONE.
interface mps_grant_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;
  localparam int PORT_W = $clog2(NUM_PORTS);

  grant_kind_e              kind;
  logic        [PORT_W-1:0] output_port;

  modport sched(output kind, output output_port);
  modport vbm(input kind, input output_port);
endinterface
