[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top miter_m43 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_snap_if.sv mps_match_if.sv mps_issue_if.sv mps_grant_if.sv mps_xsel_if.sv mps_credit_if.sv mps_mchead_if.sv mps_stat_if.sv mps_port_if.sv mps_block_if.sv mps_fill_arb.sv mps_fill_round.sv mps_fill_mcast.sv mps_fill.sv mps_syn_pkg.sv mps_syn_cfg.sv mps_syn_fill.sv gate_mps_fill_mcast.sv gate_mps_fill.sv gate_mps_syn_fill.sv miter_m43.sv
prep -top miter_m43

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
mps_mchead_if.sv
mps_stat_if.sv
mps_port_if.sv
mps_block_if.sv
mps_fill_arb.sv
mps_fill_round.sv
mps_fill_mcast.sv
mps_fill.sv
mps_syn_pkg.sv
mps_syn_cfg.sv
mps_syn_fill.sv
gate_mps_fill_mcast.sv
gate_mps_fill.sv
gate_mps_syn_fill.sv
miter_m43.sv
