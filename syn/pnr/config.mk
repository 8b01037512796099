# ============================================================================
# config.mk : flow settings of one block for the router, ASAP7
# ============================================================================

# Block, netlist and constraints come from the Makefile's layout section
export PLATFORM         = asap7
export DESIGN_NAME      = $(PNR_TOP)
export DESIGN_NICKNAME  = $(PNR_BLOCK)
export SDC_FILE         = $(PNR_SDC)
export VERILOG_FILES    = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
PNR_MACRO_NAMES ?= fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
                   fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach m,$(PNR_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(PNR_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export PLACE_DENSITY    = $(PNR_DENSITY)

# The wrappers bring every configuration bit and data lane out as a port, so
# pins take every track of the edge rather than every second.
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 20 ps over the requirement, because the extraction after
# routing moves early paths by a few picoseconds. A larger margin does not
# cover the long nets to the RAM macros, whose estimates before routing are
# far too slow, so those are repaired again after routing.
export HOLD_SLACK_MARGIN = 20

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
export PRE_CTS_TCL           = $(PNR_SCRIPTS)/reset_timing.tcl
export POST_CTS_TCL          = $(PNR_SCRIPTS)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SCRIPTS)/signoff.tcl
