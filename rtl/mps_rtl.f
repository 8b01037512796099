// Sources of both builds, in compile order
rtl/mps_pkg.sv
rtl/egr/mps_egr_pkg.sv
rtl/if/mps_slot_if.sv
rtl/if/mps_cell_if.sv
rtl/if/mps_qevt_if.sv
rtl/if/mps_grant_if.sv
rtl/if/mps_mchead_if.sv
rtl/if/mps_lane_if.sv
rtl/if/mps_xsel_if.sv
rtl/if/mps_credit_if.sv
rtl/if/mps_cfg_if.sv
rtl/if/mps_stat_if.sv
rtl/if/mps_port_if.sv
rtl/if/mps_pfc_if.sv
rtl/if/mps_block_if.sv
rtl/if/mps_sched_obs_if.sv
rtl/if/mps_snap_if.sv
rtl/if/mps_match_if.sv
rtl/if/mps_issue_if.sv
rtl/common/mps_reset_sync.sv
rtl/common/mps_ram_sp.sv
rtl/common/mps_ram_1r1w.sv
rtl/common/mps_axis_slice.sv
rtl/ing/mps_ing.sv
rtl/sched/mps_rnd.sv
rtl/sched/mps_sel.sv
rtl/sched/mps_wgt.sv
rtl/sched/mps_fill_arb.sv
rtl/sched/mps_fill_round.sv
rtl/sched/mps_fill_mcast.sv
rtl/sched/mps_fill.sv
rtl/sched/mps_srch.sv
rtl/sched/mps_grd.sv
rtl/sched/mps_sched.sv
rtl/xbar/mps_xbar.sv
rtl/egr/mps_egr_list.sv
rtl/egr/mps_egr_seq.sv
rtl/egr/mps_egr_align.sv
rtl/egr/mps_egr.sv
rtl/csr/mps_csr_stats.sv
rtl/csr/mps_csr_pfc.sv
rtl/csr/mps_csr_mark.sv
rtl/csr/mps_csr.sv
rtl/top/mps_slot_timer.sv
rtl/vbm/mps_vbm_list.sv
rtl/vbm/mps_vbm_wrr.sv
rtl/vbm/mps_vbm_oldest.sv
rtl/vbm/mps_vbm_store.sv
rtl/vbm/mps_vbm_pfc.sv
rtl/vbm/mps_vbm_mark.sv
rtl/vbm/mps_vbm.sv
rtl/top/mps_top.sv
