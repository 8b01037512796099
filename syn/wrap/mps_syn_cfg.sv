// ============================================================================
// mps_syn_cfg.sv : configuration interface from one flat vector
// ============================================================================

module mps_syn_cfg
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter int NUM_PORTS = 16
) (
  input logic          [cfg_width(NUM_PORTS)-1:0] bits,
        mps_cfg_if.csr                            cfg
);

  logic weight_mode;

  assign {cfg.input_enable, cfg.output_enable, cfg.class_weight, weight_mode,
          cfg.age_threshold, cfg.age_boost, cfg.mc_age_threshold, cfg.pack_timeout,
          cfg.rnd_seed, cfg.search_seed, cfg.seed_load, cfg.group_mask, cfg.pause_enable,
          cfg.class_limit, cfg.xoff_threshold, cfg.xon_threshold, cfg.watchdog_slots,
          cfg.mark_enable, cfg.mark_seed, cfg.mark_queue_min, cfg.mark_queue_max,
          cfg.mark_queue_slope, cfg.mark_class_min, cfg.mark_class_max, cfg.mark_class_slope} = bits;
  assign cfg.weight_mode = weight_mode_e'(weight_mode);

endmodule
