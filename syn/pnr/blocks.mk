# ============================================================================
# blocks.mk : blocks taken through layout, with their sizes
# ============================================================================

# The whole chip is far past the size that one layout run takes, so each
# unit goes through its wrapper. Per-port units run at the size of the build
# that they belong to while under about 40,000 cells. The buffer manager
# runs at the small build's size and, as vbm64, at the large build's (93,646
# cells in synthesis), and the shared units at reduced port counts.
# Each shared unit runs once small and once at the most ports that stay
# under about 60,000 cells in synthesis. The top runs whole at four ports,
# so that its own registers (reset synchronizer, slot timer, flow control at
# the boundary, copies of the blocked matrix) and the wires between the units
# are laid out too.
PNR_BLOCKS ?= ing vbm vbm64 egr xbar xbar12 sched csr csr16 link top

#                  wrapper            parameters
PNR_TOP_ing      = mps_syn_ing
PNR_PARAMS_ing   = NUM_PORTS=64
PNR_TOP_vbm      = mps_syn_vbm
PNR_PARAMS_vbm   = NUM_PORTS=16 NUM_CELLS=512
PNR_TOP_vbm64    = mps_syn_vbm
PNR_PARAMS_vbm64 = NUM_PORTS=64 NUM_CELLS=1024
PNR_TOP_egr      = mps_syn_egr
PNR_PARAMS_egr   = NUM_PORTS=64
PNR_TOP_xbar     = mps_syn_xbar
PNR_PARAMS_xbar  = NUM_PORTS=8
PNR_TOP_xbar12   = mps_syn_xbar
PNR_PARAMS_xbar12 = NUM_PORTS=12
PNR_TOP_sched    = mps_syn_sched
PNR_PARAMS_sched = NUM_PORTS=4 NUM_SEARCHERS=4
PNR_TOP_csr      = mps_syn_csr
PNR_PARAMS_csr   = NUM_PORTS=4 NUM_SEARCHERS=4 NUM_CELLS=512
PNR_TOP_csr16    = mps_syn_csr
PNR_PARAMS_csr16 = NUM_PORTS=16 NUM_SEARCHERS=4 NUM_CELLS=512
PNR_TOP_link     = mps_syn_link
PNR_PARAMS_link  = REPLAY_CELLS=128 RX_CREDITS=128
PNR_TOP_top      = mps_top
PNR_PARAMS_top   = NUM_PORTS=4 NUM_SEARCHERS=4 NUM_CELLS=512

# Core utilization and placement density in percent and as a fraction
PNR_UTIL_DEFAULT    = 40
PNR_DENSITY_DEFAULT = 0.60
PNR_UTIL_vbm        = 30
PNR_UTIL_vbm64      = 30
PNR_UTIL_link       = 30
PNR_UTIL_top        = 30
