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
    output watchdog_slots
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
    input watchdog_slots
  );
endinterface
