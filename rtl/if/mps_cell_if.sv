// ============================================================================
// mps_cell_if.sv : closed cells from ingress to buffer manager
// ============================================================================

// A cell moves when valid and ready are both high in phase 0. Its beat b is
// then on data in phase b of the same slot, with the header in beat 0.
interface mps_cell_if;
  import mps_pkg::*;

  logic              valid;
  logic              ready;
  logic [BEAT_W-1:0] data;

  modport ing(output valid, output data, input ready);
  modport vbm(input valid, input data, output ready);
endinterface
