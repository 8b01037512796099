# ============================================================================
# reset_timing.tcl : time the reset once its tree is built
# ============================================================================

# The SDC cuts rst_n because synthesis sees it unbuffered. Placement has
# buffered it by now, so the cut is taken back and the clock tree, repair and
# sign-off time it with the port delays that the SDC sets.
unset_path_exceptions -from [get_ports rst_n]
