[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
read_slang --top miter_m14 mps_pkg.sv mps_egr_pkg.sv mps_egr_align.sv gate_mps_egr_align.sv miter_m14.sv
prep -top miter_m14

[files]
mps_pkg.sv
mps_egr_pkg.sv
mps_egr_align.sv
gate_mps_egr_align.sv
miter_m14.sv
