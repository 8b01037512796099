# ============================================================================
# pnr.mk : commands of synthesis, layout and equivalence per block
# ============================================================================

# Synthesis for layout: the libraries of make synth, the platform's barred
# cells, registers kept in their polarity and the stages kept for eqcheck
PNR_DONT_USE = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

# $(1) top, $(2) parameters as NAME=VALUE, $(3) output folder
pnr_synth = gatesyn --top $(1) --threads $(SYNTH_THREADS) \
              $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --dont-use ,$(PNR_DONT_USE)) \
              --sdc syn/mps_top.sdc --same-polarity --stages $(3)/stages \
              -o $(3)/$(1).v $(addprefix -G,$(2)) -f rtl/mps_rtl.f -f syn/mps_syn.f

# Layout: the stock flow on laypnr with gatesyn's netlist. The flow's own
# synthesis is skipped by copying the netlist and SDC in place and passing
# both to make with -o. Three hooks of laypnr's own are added: the port clock
# follows the tree after the floorplan, hold is repaired on extracted wires
# after routing, and sign-off gets check_wiring.
PNR_ROUTER   = $(shell command -v laypnr)
PNR_CORES   ?= 4

# $(1) block, $(2) top, $(3) netlist, $(4) work folder (absolute),
# $(5) utilization, $(6) density
pnr_results = $(4)/results/asap7/$(1)/base
pnr_layout  = rm -rf $(addprefix $(4)/,results logs reports objects) && \
              mkdir -p $(call pnr_results,$(1),,,$(4)) && \
              cp $(3) $(call pnr_results,$(1),,,$(4))/1_2_yosys.v && \
              cp syn/mps_top.sdc $(call pnr_results,$(1),,,$(4))/1_2_yosys.sdc && \
              env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(4) \
                OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
                POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_clocks.tcl \
                POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_routed_hold.tcl \
                POST_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_wiring.tcl \
                PNR_BLOCK=$(1) PNR_TOP=$(2) PNR_NETLIST=$(abspath $(3)) \
                PNR_SDC=$(CURDIR)/syn/mps_top.sdc PNR_SCRIPTS=$(CURDIR)/syn/pnr \
                PNR_UTILIZATION=$(5) PNR_DENSITY=$(6) \
                -o $(call pnr_results,$(1),,,$(4))/1_2_yosys.v \
                -o $(call pnr_results,$(1),,,$(4))/1_2_yosys.sdc finish

# Equivalence of the routed netlist with the RTL. eqcheck refuses inputs in
# its working folder and paths through links, so it runs in the block's real
# folder with every input one folder below. Only exit 0 passes; the code is
# kept in equiv/status for the report check. The proof holds from reset,
# because synthesis may rest on states that only the reset reaches. An x of
# the reference may take any value (golden_x: dont_care): gatesyn ref writes
# reads past the end of arrays whose depth is no power of 2 as x (SV-276),
# and under golden_x: free no proof of the buffer manager ended in 30 min.
# $(1) top, $(2) parameters, $(3) block folder, $(4) routed netlist
pnr_equiv = rm -rf $(3)/equiv && mkdir -p $(3)/equiv && \
            gatesyn ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) \
              -o $(3)/equiv/ref.v $(addprefix -G,$(2)) -f rtl/mps_rtl.f -f syn/mps_syn.f && \
            cp $(4) $(3)/equiv/routed.v && \
            { echo "input_paths:"; \
              echo "  - ['equiv/ref.v', 'equiv/ref.v.boxes']"; \
              echo "  - ['equiv/routed.v', 'equiv/ref.v.boxes']"; \
              echo "verilog_design1_top: '$(1)'"; \
              echo "verilog_design2_top: '$(1)'"; \
              echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma) ,$(strip $(foreach l,$(SYNTH_LIBS),'$(l)')))]"; \
              echo "mode: replace"; \
              echo "golden_x: dont_care"; \
              echo "coarse_cells: true"; \
              echo "clock: ['clk']"; \
              echo "reset: {rst_n: 0}"; \
              echo "reset_cycles: 4"; \
              echo "hints: ['synth/stages']"; \
              echo "report_json: 'equiv/report.json'"; \
              echo "budget_wall_s: 1800"; } > $(3)/equiv/job.yaml && \
            cd "$$(realpath $(3))" && { eqcheck --config equiv/job.yaml > equiv/eqcheck.log 2>&1; \
              echo $$? > equiv/status; tail -5 equiv/eqcheck.log; }
pnr_comma := ,
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
