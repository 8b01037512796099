[tasks]
ends_kind

[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_mark mps_pkg.sv mps_vbm_mark.sv fv_mark.sv
prep -top fv_mark

[files]
../../../rtl/mps_pkg.sv
../../../rtl/vbm/mps_vbm_mark.sv
fv_mark.sv
