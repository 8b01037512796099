[tasks]
prove
writes

[options]
mode prove

[engines]
abc pdr

[script]
prove: read_slang -DFORMAL mps_pkg.sv mps_slot_if.sv mps_cell_if.sv mps_cfg_if.sv mps_stat_if.sv mps_port_if.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv mps_ram_1r1w.sv mps_axis_slice.sv mps_ing.sv mps_ing_prop.sv mps_ing_formal.sv --top mps_ing_formal
writes: read_slang -DFORMAL -DTIMEOUT_WRITES mps_pkg.sv mps_slot_if.sv mps_cell_if.sv mps_cfg_if.sv mps_stat_if.sv mps_port_if.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv mps_ram_1r1w.sv mps_axis_slice.sv mps_ing.sv mps_ing_prop.sv mps_ing_formal.sv --top mps_ing_formal
prep -top mps_ing_formal

[files]
../../../rtl/mps_pkg.sv
../../../rtl/if/mps_slot_if.sv
../../../rtl/if/mps_cell_if.sv
../../../rtl/if/mps_cfg_if.sv
../../../rtl/if/mps_stat_if.sv
../../../rtl/if/mps_port_if.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/macros/fakeregfile_32x46.sv
../../../rtl/common/mps_ram_1r1w.sv
../../../rtl/common/mps_axis_slice.sv
../../../rtl/ing/mps_ing.sv
mps_ing_prop.sv
mps_ing_formal.sv
