[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top miter_m04 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_snap_if.sv mps_match_if.sv mps_issue_if.sv mps_grant_if.sv mps_xsel_if.sv mps_credit_if.sv mps_fill.sv gate_mps_fill.sv miter_m04.sv
prep -top miter_m04

[files]
mps_pkg.sv
mps_slot_if.sv
mps_cfg_if.sv
mps_snap_if.sv
mps_match_if.sv
mps_issue_if.sv
mps_grant_if.sv
mps_xsel_if.sv
mps_credit_if.sv
mps_fill.sv
gate_mps_fill.sv
miter_m04.sv
