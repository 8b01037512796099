[tasks]
credit_kind kind credit
slots_kind  kind slots
pairs_kind  kind pairs
ends_kind   kind ends
lane_kind   kind lane
seq_kind    kind seq
reach       cover

[options]
kind: mode prove
kind: depth 1
cover: mode cover
cover: depth 28

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
credit: read_slang --top fv_egr mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
slots: read_slang --top fv_egr -D PROVE_SLOTS mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
pairs: read_slang --top fv_egr -D PROVE_PAIRS mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
ends: read_slang --top fv_egr -D PROVE_ENDS mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
lane: read_slang --top fv_egr -D PROVE_LANE mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
seq: read_slang --top fv_egr -D PROVE_SEQ mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
cover: read_slang --top fv_egr mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
prep -flatten -top fv_egr
setundef -undriven -anyseq

[files]
../../../rtl/mps_pkg.sv
../../../rtl/if/mps_slot_if.sv
../../../rtl/if/mps_cfg_if.sv
../../../rtl/if/mps_lane_if.sv
../../../rtl/if/mps_credit_if.sv
../../../rtl/if/mps_stat_if.sv
../../../rtl/if/mps_port_if.sv
../../../rtl/if/mps_pfc_if.sv
../../../rtl/egr/mps_egr_pkg.sv
../../../rtl/egr/mps_egr_list.sv
../../../rtl/egr/mps_egr.sv
fv_ram_cut.sv
fv_seq_cut.sv
fv_egr.sv
