[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top miter_m37 mps_pkg.sv mps_cfg_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_csr_stats.sv mps_csr_pfc.sv mps_csr_mark.sv mps_syn_pkg.sv gate_mps_csr.sv gate_mps_syn_csr.sv mps_csr.sv mps_syn_csr.sv miter_m37.sv
prep -top miter_m37

[files]
mps_pkg.sv
mps_cfg_if.sv
mps_stat_if.sv
mps_port_if.sv
mps_pfc_if.sv
mps_csr_stats.sv
mps_csr_pfc.sv
mps_csr_mark.sv
mps_syn_pkg.sv
mps_csr.sv
mps_syn_csr.sv
gate_mps_csr.sv
gate_mps_syn_csr.sv
miter_m37.sv
