# ============================================================================
# hold_repair.tcl : hold repair past the flow's buffer limit
# ============================================================================

# The crossbar's lanes are register to register with no logic between, so
# nearly every endpoint misses hold against the 50 ps uncertainty and the
# flow's repair stops at its limit of 20% more buffers. Repair runs again
# here with a higher limit, then the placement is legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
