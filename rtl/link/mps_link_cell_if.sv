// ============================================================================
// mps_link_cell_if.sv : cell stream between the core and the link
// ============================================================================

// A cell is eight beats, sop marking beat 0; a beat moves when valid and ready
interface mps_link_cell_if;
  import mps_link_pkg::*;

  logic                   valid;
  logic                   ready;
  logic                   sop;
  logic [LINK_DATA_W-1:0] data;

  modport src(output valid, output sop, output data, input ready);
  modport dst(input valid, input sop, input data, output ready);
endinterface
