// ============================================================================
// mps_link_beat_if.sv : one 288-bit PHY beat stream
// ============================================================================

// A beat moves when valid and ready. The receive path has no ready and ties it high.
interface mps_link_beat_if;
  import mps_link_pkg::*;

  logic                   valid;
  logic                   ready;
  logic                   start;
  logic [LINK_DATA_W-1:0] data;
  logic [LINK_SIDE_W-1:0] side;

  modport src(output valid, output start, output data, output side, input ready);
  modport dst(input valid, input start, input data, input side, output ready);
endinterface
