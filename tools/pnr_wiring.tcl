# ============================================================================
# pnr_wiring.tcl : sign-off report with laypnr's wiring check added
# ============================================================================

# Opens by metal alone, which a net that has wires can still hold
source $::env(PNR_SCRIPTS)/signoff.tcl

set wiring_faults [check_wiring]
set wiring_fd [open $::signoff_file a]
puts $wiring_fd "\n==== wiring"
puts $wiring_fd "wiring faults [format %d $wiring_faults]"
puts $wiring_fd "end"
close $wiring_fd
