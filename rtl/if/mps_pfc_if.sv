// ============================================================================
// mps_pfc_if.sv : priority flow control of one port
// ============================================================================

// pause is the registered pfc_pause of output p, and xoff the level that
// buffer manager p asks of its source. blocked is B(p, c) from a register of
// the egress. watchdog pulses for one cycle when class c of output p has been
// paused for more than WATCHDOG_SLOTS slots without a break.
interface mps_pfc_if;
  import mps_pkg::*;

  // Output side of port p
  logic [NUM_CLASSES-1:0] pause;
  logic [NUM_CLASSES-1:0] blocked;
  logic [NUM_CLASSES-1:0] paused;
  logic [NUM_CLASSES-1:0] watchdog;

  // Input side of port p
  logic [NUM_CLASSES-1:0] xoff;

  modport egr(input pause, output blocked, output paused, output watchdog);
  modport vbm(output xoff);
  modport top(output pause, input blocked, input xoff);
  modport csr(input paused, input watchdog, input xoff);
endinterface
