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
