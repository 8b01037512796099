# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# Second simulator, builds and runs in one step
ALT_SIM_RUN  = poppy sim

# Design read for latches, loops and undriven or multiply driven nets
ELAB_LINT    = gatesyn lint --rules chip --no-latches
ELAB_TRUSTED = --ours

# Synthesis at the slow corner, RVT cells, macros by their Liberty models
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    = $(addprefix --lib $(ASAP7_LIB_DIR)/, \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
                $(foreach m,$(MACRO_NAMES),--lib $(ASAP7_LIB_DIR)/$(m).lib)
SYNTH         = gatesyn --same-polarity --threads $(JOBS) $(SYNTH_LIBS)
