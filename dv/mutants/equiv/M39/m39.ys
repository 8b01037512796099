# ============================================================================
# m39.ys : egress against its M39 mutant, matched-signal equivalence
# ============================================================================

# Proved: every named signal of the two copies is equal in every cycle, from
# any start state that the copies share, with an X of the RTL read as zero in
# both. The mutant casts the one-bit discard strobe of the fill count to
# FIFO_W - 1 bits in place of FIFO_W + 1, and both casts zero-extend the same
# bit. Each matched pair is proved equal from the matched pairs of its own
# cycle, with the register values there left free, after the cells of the two
# copies that are alike and read equal signals are merged. Nothing is left out
# of the matching.
#
# The cell RAM macro is a black box in both copies. Its inputs are matched
# pairs and so are proved equal in every cycle, and the two macros then hold
# the same words, so their read data is taken as one signal of both copies.
# Mapped to flops, the macro gave 163,767 pairs to prove one bit at a time,
# and that proof was stopped unfinished. Two ports are enough, because the
# port count sizes only the port and context fields.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
read_slang --top mps_syn_egr -G NUM_PORTS=2 mps_pkg.sv mps_egr_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv macro_box_m39.sv fakeram7_64x256.sv fakeram7_2048x39.sv fakeram7_128x64.sv fakeram7_256x32.sv mps_ram_sp.sv mps_egr_list.sv mps_egr_seq.sv mps_egr_align.sv mps_syn_pkg.sv mps_syn_cfg.sv mps_egr.sv mps_syn_egr.sv
prep -flatten -top mps_syn_egr
memory_map
opt_clean
setundef -zero
design -stash gold

# ----------------------------------------------------------------------------
# Mutant
# ----------------------------------------------------------------------------
read_slang --top mps_syn_egr_mutant -G NUM_PORTS=2 mps_pkg.sv mps_egr_pkg.sv mps_slot_if.sv mps_cfg_if.sv mps_lane_if.sv mps_credit_if.sv mps_stat_if.sv mps_port_if.sv mps_pfc_if.sv macro_box_m39.sv fakeram7_64x256.sv fakeram7_2048x39.sv fakeram7_128x64.sv fakeram7_256x32.sv mps_ram_sp.sv mps_egr_list.sv mps_egr_seq.sv mps_egr_align.sv mps_syn_pkg.sv mps_syn_cfg.sv gate_mps_egr.sv gate_mps_syn_egr.sv
prep -flatten -top mps_syn_egr_mutant
memory_map
opt_clean
setundef -zero
design -stash gate

# ----------------------------------------------------------------------------
# Match and prove
# ----------------------------------------------------------------------------
design -copy-from gold -as gold mps_syn_egr
design -copy-from gate -as gate mps_syn_egr_mutant
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
