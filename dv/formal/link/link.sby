# Depths are in cycles, with 8 cycles to a frame. The handshake ends by cycle
# 47, and cell P + 1 of a run with a replay leaves the far end at cycle 110.
# The cover of that cell needs over ten minutes and is left out. The crc
# task takes about 2 minutes to 58 cycles and about 40 to 64, most of them in
# the last step, so the 64 cycles are in the group regress.
[tasks]
order
backpressure
stalls
crc crc_any
crc_deep crc_any regress
start
reach
reach_deep

[options]
order: mode bmc
order: depth 111
backpressure: mode bmc
backpressure: depth 80
stalls: mode bmc
stalls: depth 54
crc_any: mode bmc
crc: depth 58
crc_deep: depth 64
start: mode bmc
start: depth 29
reach: mode cover
reach: depth 75
reach_deep: mode cover
reach_deep: depth 85

[engines]
order: abc bmc3
backpressure: abc bmc3
stalls: abc bmc3
crc_any: abc bmc3
start: abc bmc3
reach: smtbmc yices
reach_deep: smtbmc yices

[script]
order: read_slang --top fv_link -G SINK_STALLS=0 -G SOURCE_GAPS=0 -G PHY_STALLS=0 -G DATA_ERRORS=0 -G CRC_CHECK=0 mps_link_pkg.sv mps_link_cell_if.sv mps_link_beat_if.sv mps_link_state_if.sv mps_link_frame_if.sv mps_link_ack_if.sv mps_link_cfg_if.sv mps_link_event_if.sv mps_link_crc.sv mps_link_tx.sv mps_link_rx.sv mps_link_init.sv mps_link_csr.sv mps_link.sv mps_reset_sync.sv fv_link_pkg.sv fv_ram_narrow.sv fv_link_flow.sv fv_link.sv
backpressure: read_slang --top fv_link -G PHY_STALLS=0 -G DATA_ERRORS=0 -G CRC_CHECK=0 mps_link_pkg.sv mps_link_cell_if.sv mps_link_beat_if.sv mps_link_state_if.sv mps_link_frame_if.sv mps_link_ack_if.sv mps_link_cfg_if.sv mps_link_event_if.sv mps_link_crc.sv mps_link_tx.sv mps_link_rx.sv mps_link_init.sv mps_link_csr.sv mps_link.sv mps_reset_sync.sv fv_link_pkg.sv fv_ram_narrow.sv fv_link_flow.sv fv_link.sv
stalls: read_slang --top fv_link -G DATA_ERRORS=0 -G CRC_CHECK=0 mps_link_pkg.sv mps_link_cell_if.sv mps_link_beat_if.sv mps_link_state_if.sv mps_link_frame_if.sv mps_link_ack_if.sv mps_link_cfg_if.sv mps_link_event_if.sv mps_link_crc.sv mps_link_tx.sv mps_link_rx.sv mps_link_init.sv mps_link_csr.sv mps_link.sv mps_reset_sync.sv fv_link_pkg.sv fv_ram_narrow.sv fv_link_flow.sv fv_link.sv
crc_any: read_slang --top fv_link -G SINK_STALLS=0 -G SOURCE_GAPS=0 -G PHY_STALLS=0 mps_link_pkg.sv mps_link_cell_if.sv mps_link_beat_if.sv mps_link_state_if.sv mps_link_frame_if.sv mps_link_ack_if.sv mps_link_cfg_if.sv mps_link_event_if.sv mps_link_crc.sv mps_link_tx.sv mps_link_rx.sv mps_link_init.sv mps_link_csr.sv mps_link.sv mps_reset_sync.sv fv_link_pkg.sv fv_ram_narrow.sv fv_link_flow.sv fv_link.sv
start: read_slang --top fv_link mps_link_pkg.sv mps_link_cell_if.sv mps_link_beat_if.sv mps_link_state_if.sv mps_link_frame_if.sv mps_link_ack_if.sv mps_link_cfg_if.sv mps_link_event_if.sv mps_link_crc.sv mps_link_tx.sv mps_link_rx.sv mps_link_init.sv mps_link_csr.sv mps_link.sv mps_reset_sync.sv fv_link_pkg.sv fv_ram_narrow.sv fv_link_flow.sv fv_link.sv
reach: read_slang --top fv_link -G SCRIPTED=1 -G SINK_STALLS=0 -G SOURCE_GAPS=0 -G PHY_STALLS=0 -G DATA_ERRORS=0 -G CRC_CHECK=0 mps_link_pkg.sv mps_link_cell_if.sv mps_link_beat_if.sv mps_link_state_if.sv mps_link_frame_if.sv mps_link_ack_if.sv mps_link_cfg_if.sv mps_link_event_if.sv mps_link_crc.sv mps_link_tx.sv mps_link_rx.sv mps_link_init.sv mps_link_csr.sv mps_link.sv mps_reset_sync.sv fv_link_pkg.sv fv_ram_narrow.sv fv_link_flow.sv fv_link.sv
reach_deep: read_slang --top fv_link -G SCRIPTED=1 -G DEEP_COVERS=1 -G SINK_STALLS=0 -G SOURCE_GAPS=0 -G PHY_STALLS=0 -G DATA_ERRORS=0 -G CRC_CHECK=0 mps_link_pkg.sv mps_link_cell_if.sv mps_link_beat_if.sv mps_link_state_if.sv mps_link_frame_if.sv mps_link_ack_if.sv mps_link_cfg_if.sv mps_link_event_if.sv mps_link_crc.sv mps_link_tx.sv mps_link_rx.sv mps_link_init.sv mps_link_csr.sv mps_link.sv mps_reset_sync.sv fv_link_pkg.sv fv_ram_narrow.sv fv_link_flow.sv fv_link.sv
prep -flatten -top fv_link
# Registers without a reset start at zero, except in the start task. This
# holds the unused data bits constant and shortens the runs about twofold.
order: setundef -init -zero
backpressure: setundef -init -zero
stalls: setundef -init -zero
crc_any: setundef -init -zero
reach: setundef -init -zero
reach_deep: setundef -init -zero
# The covers need no assertion
reach: chformal -assert -remove
reach_deep: chformal -assert -remove

[files]
../../../rtl/link/mps_link_pkg.sv
../../../rtl/link/mps_link_cell_if.sv
../../../rtl/link/mps_link_beat_if.sv
../../../rtl/link/mps_link_state_if.sv
../../../rtl/link/mps_link_frame_if.sv
../../../rtl/link/mps_link_ack_if.sv
../../../rtl/link/mps_link_cfg_if.sv
../../../rtl/link/mps_link_event_if.sv
../../../rtl/link/mps_link_crc.sv
../../../rtl/link/mps_link_tx.sv
../../../rtl/link/mps_link_rx.sv
../../../rtl/link/mps_link_init.sv
../../../rtl/link/mps_link_csr.sv
../../../rtl/link/mps_link.sv
../../../rtl/common/mps_reset_sync.sv
fv_link_pkg.sv
fv_ram_narrow.sv
fv_link_flow.sv
fv_link.sv
