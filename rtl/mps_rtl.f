// Common sources of both builds
rtl/mps_pkg.sv
rtl/if/mps_slot_if.sv
rtl/if/mps_cell_if.sv
rtl/if/mps_qevt_if.sv
rtl/if/mps_grant_if.sv
rtl/if/mps_lane_if.sv
rtl/if/mps_xsel_if.sv
rtl/if/mps_credit_if.sv
rtl/if/mps_cfg_if.sv
rtl/if/mps_stat_if.sv
rtl/if/mps_sched_obs_if.sv
rtl/if/mps_snap_if.sv
rtl/if/mps_match_if.sv
rtl/if/mps_issue_if.sv
