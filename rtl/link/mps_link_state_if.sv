// ============================================================================
// mps_link_state_if.sv : link state from mps_link_init
// ============================================================================

// enter_init pulses in the first cycle of INIT, whether from DOWN or ACTIVE.
// leave_active pulses in the first cycle after ACTIVE, in INIT or DOWN.
interface mps_link_state_if;
  import mps_link_pkg::*;

  link_state_t state;
  logic        epoch;
  logic        peer_epoch;
  logic        seen;
  logic        enter_init;
  logic        leave_active;

  modport init(
    output state,
    output epoch,
    output peer_epoch,
    output seen,
    output enter_init,
    output leave_active
  );
  modport unit(
    input state,
    input epoch,
    input peer_epoch,
    input seen,
    input enter_init,
    input leave_active
  );
endinterface
