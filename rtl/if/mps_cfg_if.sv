// ============================================================================
// mps_cfg_if.sv : register fields driven by mps_csr
// ============================================================================

interface mps_cfg_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;

  logic         [  NUM_PORTS-1:0]                     input_enable;
  logic         [  NUM_PORTS-1:0]                     output_enable;
  logic         [NUM_CLASSES-1:0][CLASS_WEIGHT_W-1:0] class_weight;
  weight_mode_e                                       weight_mode;
  logic         [       TS_W-1:0]                     age_threshold;
  logic         [   WEIGHT_W-1:0]                     age_boost;
  logic         [       TS_W-1:0]                     mc_age_threshold;
  logic         [  TIMEOUT_W-1:0]                     pack_timeout;
  logic         [     SEED_W-1:0]                     rnd_seed;
  logic         [     SEED_W-1:0]                     search_seed;
  logic                                               seed_load;
  logic         [ NUM_GROUPS-1:0][     NUM_PORTS-1:0] group_mask;

  // Priority flow control
  logic         [  NUM_PORTS-1:0]                     pause_enable;
  logic         [CLASS_LIMIT_W-1:0]                   class_limit;
  logic         [NUM_CLASSES-1:0][   THRESHOLD_W-1:0] xoff_threshold;
  logic         [NUM_CLASSES-1:0][   THRESHOLD_W-1:0] xon_threshold;
  logic         [ WATCHDOG_W-1:0]                     watchdog_slots;

  // Congestion marking, per class c
  logic         [NUM_CLASSES-1:0]                     mark_enable;
  logic         [MARK_LFSR_W-1:0]                     mark_seed;
  logic         [NUM_CLASSES-1:0][  MARK_DEPTH_W-1:0] mark_queue_min;
  logic         [NUM_CLASSES-1:0][  MARK_DEPTH_W-1:0] mark_queue_max;
  logic         [NUM_CLASSES-1:0][  MARK_SLOPE_W-1:0] mark_queue_slope;
  logic         [NUM_CLASSES-1:0][  MARK_DEPTH_W-1:0] mark_class_min;
  logic         [NUM_CLASSES-1:0][  MARK_DEPTH_W-1:0] mark_class_max;
  logic         [NUM_CLASSES-1:0][  MARK_SLOPE_W-1:0] mark_class_slope;

  modport csr(
    output input_enable,
    output output_enable,
    output class_weight,
    output weight_mode,
    output age_threshold,
    output age_boost,
    output mc_age_threshold,
    output pack_timeout,
    output rnd_seed,
    output search_seed,
    output seed_load,
    output group_mask,
    output pause_enable,
    output class_limit,
    output xoff_threshold,
    output xon_threshold,
    output watchdog_slots,
    output mark_enable,
    output mark_seed,
    output mark_queue_min,
    output mark_queue_max,
    output mark_queue_slope,
    output mark_class_min,
    output mark_class_max,
    output mark_class_slope
  );
  modport unit(
    input input_enable,
    input output_enable,
    input class_weight,
    input weight_mode,
    input age_threshold,
    input age_boost,
    input mc_age_threshold,
    input pack_timeout,
    input rnd_seed,
    input search_seed,
    input seed_load,
    input group_mask,
    input pause_enable,
    input class_limit,
    input xoff_threshold,
    input xon_threshold,
    input watchdog_slots,
    input mark_enable,
    input mark_seed,
    input mark_queue_min,
    input mark_queue_max,
    input mark_queue_slope,
    input mark_class_min,
    input mark_class_max,
    input mark_class_slope
  );
endinterface
