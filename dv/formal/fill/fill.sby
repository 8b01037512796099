[tasks]
age_bmc16   agebmc
grants_kind kind default
age_order   orderkind
reach       cover

[options]
kind: mode prove
kind: depth 16
orderkind: mode prove
orderkind: depth 8
agebmc: mode bmc
agebmc: depth 16
cover: mode cover
cover: depth 40

[engines]
kind: smtbmc yices
orderkind: smtbmc bitwuzla
agebmc: abc bmc3
cover: smtbmc yices

[script]
kind: read_slang --top fv_fill -D PROVE_GRANTS -D AGE_CUT mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_snap_if.sv mps_match_if.sv mps_issue_if.sv mps_grant_if.sv mps_xsel_if.sv mps_credit_if.sv mps_mchead_if.sv mps_stat_if.sv mps_port_if.sv mps_block_if.sv mps_fill_arb.sv mps_fill_round.sv mps_fill_mcast.sv mps_fill.sv fv_fill.sv
orderkind: read_slang --top fv_fill -D PROVE_ORDER mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_snap_if.sv mps_match_if.sv mps_issue_if.sv mps_grant_if.sv mps_xsel_if.sv mps_credit_if.sv mps_mchead_if.sv mps_stat_if.sv mps_port_if.sv mps_block_if.sv mps_fill_arb.sv mps_fill_round.sv mps_fill_mcast.sv mps_fill.sv fv_fill.sv
agebmc: read_slang --top fv_fill -D PROVE_AGE mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_snap_if.sv mps_match_if.sv mps_issue_if.sv mps_grant_if.sv mps_xsel_if.sv mps_credit_if.sv mps_mchead_if.sv mps_stat_if.sv mps_port_if.sv mps_block_if.sv mps_fill_arb.sv mps_fill_round.sv mps_fill_mcast.sv mps_fill.sv fv_fill.sv
cover: read_slang --top fv_fill mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_snap_if.sv mps_match_if.sv mps_issue_if.sv mps_grant_if.sv mps_xsel_if.sv mps_credit_if.sv mps_mchead_if.sv mps_stat_if.sv mps_port_if.sv mps_block_if.sv mps_fill_arb.sv mps_fill_round.sv mps_fill_mcast.sv mps_fill.sv fv_fill.sv
prep -top fv_fill
# Age registers free in the grant task, their order assumed as age_order proves
# age_bmc16 is bounded at 16 cycles from reset
kind: cutpoint w:u_fill.u_mcast.old_q w:u_fill.u_mcast.older_q w:u_fill.u_mcast.saturated_q

[files]
../../../rtl/mps_pkg.sv
../../../rtl/if/mps_slot_if.sv
../../../rtl/if/mps_cfg_if.sv
../../../rtl/if/mps_snap_if.sv
../../../rtl/if/mps_match_if.sv
../../../rtl/if/mps_issue_if.sv
../../../rtl/if/mps_grant_if.sv
../../../rtl/if/mps_xsel_if.sv
../../../rtl/if/mps_credit_if.sv
../../../rtl/if/mps_mchead_if.sv
../../../rtl/if/mps_stat_if.sv
../../../rtl/if/mps_port_if.sv
../../../rtl/if/mps_block_if.sv
../../../rtl/sched/mps_fill_arb.sv
../../../rtl/sched/mps_fill_round.sv
../../../rtl/sched/mps_fill_mcast.sv
../../../rtl/sched/mps_fill.sv
fv_fill.sv
