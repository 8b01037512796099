[tasks]
argmax_pdr  argmax pdr
argmax_kind argmax kind
sums_kind   sums kind

[options]
mode prove
argmax_kind: depth 24
sums_kind: depth 18

[engines]
pdr: abc pdr
kind: smtbmc bitwuzla

[script]
argmax: read_slang --top fv_sel mps_pkg.sv mps_slot_if.sv mps_match_if.sv mps_snap_if.sv mps_issue_if.sv mps_sched_obs_if.sv mps_sel.sv fv_sel.sv
sums: read_slang -D FV_SUMS --top fv_sel mps_pkg.sv mps_slot_if.sv mps_match_if.sv mps_snap_if.sv mps_issue_if.sv mps_sched_obs_if.sv mps_sel.sv fv_sel.sv
prep -top fv_sel

[files]
../../../rtl/mps_pkg.sv
../../../rtl/if/mps_slot_if.sv
../../../rtl/if/mps_match_if.sv
../../../rtl/if/mps_snap_if.sv
../../../rtl/if/mps_issue_if.sv
../../../rtl/if/mps_sched_obs_if.sv
../../../rtl/sched/mps_sel.sv
fv_sel.sv
