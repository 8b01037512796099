# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# Second simulator, builds and runs in one step
ALT_SIM_RUN  = poppy sim

# Design read for latches, loops and undriven or multiply driven nets
ELAB_LINT    = gatesyn lint --rules chip --no-latches
ELAB_TRUSTED = --ours
