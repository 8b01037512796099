[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top miter_m48 mps_pkg.sv mps_egr_pkg.sv mps_ram_sp.sv mps_egr_seq.sv gate_mps_egr_seq.sv miter_m48.sv
prep -top miter_m48

[files]
mps_pkg.sv
mps_egr_pkg.sv
mps_ram_sp.sv
mps_egr_seq.sv
gate_mps_egr_seq.sv
miter_m48.sv
