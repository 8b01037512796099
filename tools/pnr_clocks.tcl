# ============================================================================
# pnr_clocks.tcl : port clock follows the clock tree
# ============================================================================

# Set once after the floorplan and kept in the database, so every later step,
# report and written SDC gives the virtual port clock the tree's insertion
# delay. The flow's PNR_ALIGN_VIRTUAL_CLOCKS=1 alone left its latency at 0.
align_virtual_clocks -follow
