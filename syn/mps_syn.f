// Flat-port wrappers that let synthesis take one unit at a build's parameters
syn/wrap/mps_syn_pkg.sv
syn/wrap/mps_syn_cfg.sv
syn/wrap/mps_syn_wgt.sv
syn/wrap/mps_syn_sched.sv
syn/wrap/mps_syn_fill.sv
syn/wrap/mps_syn_xbar.sv
syn/wrap/mps_syn_ing.sv
syn/wrap/mps_syn_vbm.sv
syn/wrap/mps_syn_egr.sv
syn/wrap/mps_syn_csr.sv
// Sources of the cell link, as in rtl/mps_link.f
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
syn/wrap/mps_syn_link.sv
