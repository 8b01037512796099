[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top miter_m16 mps_pkg.sv mps_egr_pkg.sv mps_ram_sp.sv mps_egr_seq.sv gate_mps_egr_seq.sv miter_m16.sv
prep -top miter_m16

[files]
mps_pkg.sv
mps_egr_pkg.sv
mps_ram_sp.sv
mps_egr_seq.sv
gate_mps_egr_seq.sv
miter_m16.sv
