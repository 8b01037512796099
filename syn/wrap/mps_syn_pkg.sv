// ============================================================================
// mps_syn_pkg.sv : widths of the flat ports of unit wrappers
// ============================================================================

package mps_syn_pkg;
  import mps_pkg::*;

  function automatic int cfg_width(int num_ports);
    return 2 * num_ports + NUM_CLASSES * CLASS_WEIGHT_W + 1 + 2 * TS_W + WEIGHT_W + TIMEOUT_W
         + 2 * SEED_W + 1 + NUM_GROUPS * num_ports + num_ports + CLASS_LIMIT_W
         + 2 * NUM_CLASSES * THRESHOLD_W + WATCHDOG_W + NUM_CLASSES + MARK_LFSR_W
         + NUM_CLASSES * (4 * MARK_DEPTH_W + 2 * MARK_SLOPE_W);
  endfunction

endpackage
