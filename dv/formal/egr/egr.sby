[tasks]
credit       kind
pick         kind
seq          seqkind
lane         kind
pairs        kind
slots_listed kind
slots_held   kind
slots_free   kind
ends_heads   kind
ends_tails   kind
ends_free    kind
ends_rest    kind
watchdog     kind
reach        cover

[options]
kind: mode prove
kind: depth 1
seqkind: mode prove
seqkind: depth 1
cover: mode cover
cover: depth 20
# Traces go to VCD through the witness files, because the solver's own VCD
# writer took more than half of the reach task's time
vcd_sim on

[engines]
kind: smtbmc bitwuzla
seqkind: smtbmc yices
cover: smtbmc bitwuzla

[script]
credit: read_slang --top fv_egr mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
pick: read_slang --top fv_egr -D PROVE_PICK mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
seq: read_slang --top fv_egr -D PROVE_SEQ mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
lane: read_slang --top fv_egr -D PROVE_LANE mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
pairs: read_slang --top fv_egr -D PROVE_PAIRS mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
slots_listed: read_slang --top fv_egr -D PROVE_SLOTS -D PART=0 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
slots_held: read_slang --top fv_egr -D PROVE_SLOTS -D PART=1 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
slots_free: read_slang --top fv_egr -D PROVE_SLOTS -D PART=2 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
ends_heads: read_slang --top fv_egr -D PROVE_ENDS -D PART=0 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
ends_tails: read_slang --top fv_egr -D PROVE_ENDS -D PART=1 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
ends_free: read_slang --top fv_egr -D PROVE_ENDS -D PART=2 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
ends_rest: read_slang --top fv_egr -D PROVE_ENDS -D PART=3 mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
watchdog: read_slang --top fv_egr -D PROVE_WATCHDOG mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
cover: read_slang --top fv_egr mps_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv mps_egr_pkg.sv fv_ram_cut.sv fv_seq_cut.sv mps_egr_list.sv mps_egr.sv fv_egr.sv
prep -flatten -top fv_egr
setundef -undriven -anyseq
# The covers use only some bits of the groups' past register, so it is split
# and the slot, pair and arrival-number checks that only the other bits read
# are removed
cover: splitcells
cover: opt_clean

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
