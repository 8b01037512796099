[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top miter_m55 mps_link_pkg.sv mps_link_state_if.sv mps_link_beat_if.sv mps_link_frame_if.sv mps_link_ack_if.sv mps_link_cell_if.sv mps_link_event_if.sv mps_link_crc.sv ram_stand_in.sv mps_link_rx.sv gate_mps_link_rx.sv miter_m55.sv
prep -top miter_m55

[files]
mps_link_pkg.sv
mps_link_state_if.sv
mps_link_beat_if.sv
mps_link_frame_if.sv
mps_link_ack_if.sv
mps_link_cell_if.sv
mps_link_event_if.sv
mps_link_crc.sv
ram_stand_in.sv
mps_link_rx.sv
gate_mps_link_rx.sv
miter_m55.sv
