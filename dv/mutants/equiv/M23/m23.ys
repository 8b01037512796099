# ============================================================================
# m23.ys : ingress against its M23 mutant, matched-signal induction
# ============================================================================

# Proved: every output, and every named signal of the two copies but the
# ready register and the ready it drives, is equal in every cycle, for every
# input sequence (reset at any cycle included), from any start state that the
# copies share. Each matched pair is proved equal from the matched pairs it
# reads, in its own cycle and one cycle back, with the register values there
# left free. In the first cycle every pair is equal because the state is, so
# by induction over the cycles every pair is equal in every cycle. Assumed:
# only the shared start, and an X of the RTL read as zero in both copies (the
# row RAM's output row flop has no reset and can start past its only row).
#
# The ready register differs only in the cycle after a reset, when the input
# slice's output entry is empty, so the beat strobe is low in both copies and
# the slice ignores the ready. Two ports are enough, because the port count
# sizes only the port and mask fields. Both copies go through the ingress
# wrapper of synthesis, which takes the configuration as one flat vector.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
read_slang --top mps_syn_ing -G NUM_PORTS=2 mps_pkg.sv mps_slot_if.sv mps_cell_if.sv mps_cfg_if.sv mps_stat_if.sv mps_port_if.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv mps_ram_1r1w.sv mps_axis_slice.sv mps_syn_pkg.sv mps_syn_cfg.sv mps_ing.sv mps_syn_ing.sv
prep -flatten -top mps_syn_ing
memory_map
opt_clean
setundef -zero
design -stash gold

# ----------------------------------------------------------------------------
# Mutant
# ----------------------------------------------------------------------------
read_slang --top mps_syn_ing_mutant -G NUM_PORTS=2 mps_pkg.sv mps_slot_if.sv mps_cell_if.sv mps_cfg_if.sv mps_stat_if.sv mps_port_if.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv mps_ram_1r1w.sv mps_axis_slice.sv mps_syn_pkg.sv mps_syn_cfg.sv gate_mps_ing.sv gate_mps_syn_ing.sv
prep -flatten -top mps_syn_ing_mutant
memory_map
opt_clean
setundef -zero
design -stash gate

# ----------------------------------------------------------------------------
# Match and prove
# ----------------------------------------------------------------------------
design -copy-from gold -as gold mps_syn_ing
design -copy-from gate -as gate mps_syn_ing_mutant
equiv_make -blacklist unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_status -assert
