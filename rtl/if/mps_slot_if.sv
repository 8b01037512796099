// ============================================================================
// mps_slot_if.sv : slot phase and slot count broadcast
// ============================================================================

interface mps_slot_if;
  import mps_pkg::*;

  logic [PHASE_W-1:0] phase;
  logic [TS_W-1:0]    slot;

  modport timer(output phase, output slot);
  modport unit(input phase, input slot);
endinterface
