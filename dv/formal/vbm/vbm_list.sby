[tasks]
cells4 bmc
cells16 bmc
flush4 bmc
flush16 bmc
cover4 cover

[options]
bmc: mode bmc
cover: mode cover
cells4: depth 56
cells16: depth 40
flush4: depth 48
flush16: depth 32
cover4: depth 56

[engines]
bmc: abc bmc3
cover: smtbmc boolector

[script]
cells4: read_slang --top vbm_list_formal -G NUM_QUEUES=4 -G NUM_CELLS=4 -G FLUSH=0 mps_pkg.sv mps_ram_sp.sv mps_vbm_list.sv vbm_list_formal.sv
cells16: read_slang --top vbm_list_formal -G NUM_QUEUES=20 -G NUM_CELLS=16 -G FLUSH=0 mps_pkg.sv mps_ram_sp.sv mps_vbm_list.sv vbm_list_formal.sv
flush4: read_slang --top vbm_list_formal -G NUM_QUEUES=4 -G NUM_CELLS=4 mps_pkg.sv mps_ram_sp.sv mps_vbm_list.sv vbm_list_formal.sv
flush16: read_slang --top vbm_list_formal -G NUM_QUEUES=20 -G NUM_CELLS=16 mps_pkg.sv mps_ram_sp.sv mps_vbm_list.sv vbm_list_formal.sv
cover4: read_slang --top vbm_list_formal -G NUM_QUEUES=4 -G NUM_CELLS=4 mps_pkg.sv mps_ram_sp.sv mps_vbm_list.sv vbm_list_formal.sv
prep -top vbm_list_formal

[files]
../../../rtl/mps_pkg.sv
../../../rtl/common/mps_ram_sp.sv
../../../rtl/vbm/mps_vbm_list.sv
vbm_list_formal.sv
