// Sources of the cell link, in compile order. The reset synchronizer and the
// RAM wrapper come from rtl/mps_rtl.f, the macro models from rtl/mps_macros.f.
rtl/link/mps_link_pkg.sv
rtl/link/mps_link_cell_if.sv
rtl/link/mps_link_beat_if.sv
rtl/link/mps_link_state_if.sv
rtl/link/mps_link_frame_if.sv
rtl/link/mps_link_ack_if.sv
rtl/link/mps_link_cfg_if.sv
rtl/link/mps_link_event_if.sv
rtl/link/mps_link_crc.sv
rtl/link/mps_link_tx.sv
rtl/link/mps_link_rx.sv
rtl/link/mps_link_init.sv
rtl/link/mps_link_csr.sv
rtl/link/mps_link.sv
