# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# Second simulator, builds and runs in one step. The top starts from random
# state in two-state form, as in the first simulator, because the top-level
# testbench checks that its output flops start randomized. Unit testbenches
# start from X.
ALT_SIM_RUN  = poppy sim --two-state=random:1 --two-state-module mps_top

# Design read for latches, loops and undriven or multiply driven nets
ELAB_LINT    = gatesyn lint --rules chip --no-latches
ELAB_TRUSTED = --ours

# Synthesis at the slow corner, RVT cells, macros by their Liberty models
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    = $(addprefix $(ASAP7_LIB_DIR)/, \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
                $(foreach m,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(m).lib)
SYNTH_THREADS ?= 4

# One top or unit through synth.tcl: $(1) top, $(2) file lists, $(3) SDC,
# $(4) output folder, $(5) parameters as NAME=VALUE
synth_run = gatesyn tools/synth.tcl threads $(SYNTH_THREADS) \
              $(addprefix lib ,$(SYNTH_LIBS)) \
              top $(1) $(addprefix list ,$(2)) sdc $(3) out $(4) $(addprefix param ,$(5))

# Figures of a synthesis log, and its pass condition: the estimate of the
# layout meets the clock. The slack of report_results is taken before repair
# and is not used.
synth_figures = grep -E '^synth.tcl:|^Note: \[FLOW-04[0246]\]' $(1)
synth_met     = grep -q 'FLOW-040.* is met' $(1)

# Gate-level runs in the second simulator: the kit's RVT cell models with
# their specify blocks off, so every register and macro starts unknown
GLS_CELL_DIR    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(GLS_CELL_DIR)/empty.v
GLS_SIM_RUN     = poppy sim --timescale 1ns/1ps -nospecify --threads 2 --build-threads 2
