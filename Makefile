# ============================================================================
# Makefile : lint, elaboration, tests, proofs and quality runs
# ============================================================================

BUILD      ?= small
TRAFFIC    ?= diagonal
LOAD       ?= 0.95
SLOTS      ?= 20000
SEED       ?= 7
JOBS       ?= $(shell nproc)
BUILD_JOBS ?= $(JOBS)

include tools/tools.mk

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
BUILDS        = small large
PARAMS_small  = -GNUM_PORTS=16 -GNUM_SEARCHERS=4 -GNUM_CELLS=512
PARAMS_large  = -GNUM_PORTS=64 -GNUM_SEARCHERS=8 -GNUM_CELLS=1024
MACRO_MODELS  = $(shell grep -v '^\s*//' rtl/mps_macros.f)

VERILATOR     = verilator
# Lint writes no model, so the optimizer is off: at 64 ports it spent most of
# the lint time on the unrolled loops and the bound checkers' assertions
LINT_FLAGS    = --lint-only -Wall -O0 rtl/lint_waivers.vlt
# A build compiles its four C++ groups SIM_BUILD_JOBS at a time. The groups
# are fixed, so the model and the compiler's work do not change with the
# cores, and Verilator itself runs on one thread, which took it as long as
# four did. The model's hot code is compiled with -O1 in place of the -Os
# default: the 64-port scheduler testbench then built in 1,051 CPU s
# against 1,541, and its three runs took 17% less CPU time. At -O0 it built
# in 281 CPU s against 518 but its three runs took 704 against 69, so only
# the 64-port fill takes -O0 (dv/fill/build_options.txt). The simulator's
# runtime library stays at its -Os default, because -O0 saved only 1.3 CPU s
# of its 11.4 in every build.
SIM_BUILD_JOBS ?= 4
SIM_FLAGS     = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -O2 -MAKEFLAGS OPT_FAST=-O1 \
                --output-groups 4 --build-jobs $(SIM_BUILD_JOBS) --verilate-jobs 1
COV_OPTIONS   = --coverage-flags "--coverage-line --coverage-user" \
                --coverage-skip dv/coverage/skipped.txt
SIM_LISTS     = --file-list rtl/mps_rtl.f --file-list rtl/mps_macros.f --file-list rtl/mps_sva.f

TESTS ?= top sched fill vbm egr ing srch rnd grd wgt csr xbar ram link

# CI keeps one lock file per core in the folder CI_SLOTS, and every lint run,
# build, simulation and proof holds one while it runs, so that the stages
# running side by side never load more cores than there are
take_slot = if [ -n "$${CI_SLOTS:-}" ]; then while :; do for slot in $$CI_SLOTS/*; do \
              exec 9>> $$slot; flock -n 9 && break 2; done; sleep 1; done; fi

.PHONY: lint elab model-test model test regress test-alt coverage formal quality quality-study mutants synth gls format clean

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Both linters on both builds and on the cell link run side by side, each
# into its own log. The link is linted at its default sizes.
LINT_TOP_small  = mps_top
LINT_TOP_large  = mps_top
LINT_TOP_link   = mps_link
LINT_LISTS_small = -f rtl/mps_small.f -f rtl/mps_macros.f -f rtl/mps_sva.f
LINT_LISTS_large = -f rtl/mps_large.f -f rtl/mps_macros.f -f rtl/mps_sva.f
LINT_LISTS_link  = -f rtl/mps_rtl.f -f rtl/mps_macros.f -f rtl/mps_link.f -f rtl/mps_link_sva.f
LINT_WAIVERS_link = rtl/link/lint_waivers_link.vlt
LINT_TARGETS    = $(BUILDS) link

lint_verilator = $(VERILATOR) $(LINT_FLAGS) --top-module $(LINT_TOP_$(1)) \
                   $(LINT_WAIVERS_$(1)) $(LINT_LISTS_$(1)) \
                   > build/lint_verilator_$(1).log 2>&1; echo $$? > build/lint_verilator_$(1).rc
lint_slang     = slang --top $(LINT_TOP_$(1)) $(LINT_LISTS_$(1)) \
                   > build/lint_slang_$(1).log 2>&1 && grep -q ' 0 errors, 0 warnings' build/lint_slang_$(1).log; \
                 echo $$? > build/lint_slang_$(1).rc

lint:
	@rm -f build/lint_*.rc
	@$(foreach b,$(LINT_TARGETS),($(take_slot); $(call lint_verilator,$(b))) & \
	  ($(take_slot); $(call lint_slang,$(b))) &) wait
	@pass=0; fail=0; \
	for b in $(LINT_TARGETS); do \
	  for tool in verilator slang; do \
	    if [ "$$(cat build/lint_$${tool}_$$b.rc 2> /dev/null)" = 0 ]; \
	    then echo "lint $$tool $$b PASS"; pass=$$((pass+1)); \
	    else echo "lint $$tool $$b FAIL"; tail -40 build/lint_$${tool}_$$b.log; fail=$$((fail+1)); fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

lint elab test regress test-alt coverage formal quality mutants: | build
build:
	@mkdir -p build

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
ELAB_TOP_small   = mps_top
ELAB_TOP_large   = mps_top
ELAB_TOP_link    = mps_link
ELAB_LISTS_small = -f rtl/mps_small.f
ELAB_LISTS_large = -f rtl/mps_large.f
ELAB_LISTS_link  = -f rtl/mps_rtl.f -f rtl/mps_link.f

elab:
	@$(take_slot); pass=0; fail=0; \
	$(foreach b,$(LINT_TARGETS),b=$(b); \
	  if $(ELAB_LINT) --top $(ELAB_TOP_$(b)) $(foreach f,$(MACRO_MODELS),$(ELAB_TRUSTED) $(f)) \
	       $(ELAB_LISTS_$(b)) > build/elab_$$b.log 2>&1; \
	  then echo "elab $$b PASS"; pass=$$((pass+1)); \
	  else echo "elab $$b FAIL"; tail -40 build/elab_$$b.log; fail=$$((fail+1)); fi;) \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
model-test: | build
	@$(take_slot); python3 model/test_model.py > build/model_test.log 2>&1; rc=$$?; cat build/model_test.log; \
	passed=$$(grep -c '^PASS' build/model_test.log); failed=$$(grep -c '^FAIL' build/model_test.log); \
	if [ $$rc -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0

# The small build's test builds carry line, branch and user coverage, except
# those whose runs are all listed in dv/coverage/skipped.txt, and each run
# writes its data under the build folder, so make coverage can count make
# test's runs (COVERAGE_FROM=build/test_small) instead of building and running
# them again.
run_tests = python3 dv/run_tests.py --tests $(TESTS) --jobs $(JOBS) --build-jobs $(BUILD_JOBS) \
              --sim-build "$(VERILATOR) $(SIM_FLAGS)" $(SIM_LISTS) \
              --top-params "$(PARAMS_$(BUILD))" --build-dir build/$(1)_$(BUILD) \
              $(if $(filter small,$(BUILD)),$(COV_OPTIONS) --coverage-dir build/$(1)_small/coverage)

test: model-test
	$(call run_tests,test)

# The full regression adds the extra seeds and long runs of every
# dv/*/regress.txt to the runs of make test, with the same builds and pass
# rules, and then the proof tasks of the group regress. Its coverage data can be counted with COVERAGE_FROM=build/regress_small.
regress: model-test
	$(call run_tests,regress) --regress
	$(MAKE) --no-print-directory formal FORMAL_SET=regress

test-alt:
	python3 dv/run_tests.py --tests $(TESTS) --jobs $(JOBS) \
	  --sim-run "$(ALT_SIM_RUN)" $(SIM_LISTS) --top-params "$(PARAMS_$(BUILD))" \
	  --build-dir build/test_alt_$(BUILD)

# Line, branch and cover point coverage of the small build's runs
COVERAGE_FROM ?=

coverage:
	python3 dv/coverage/coverage.py --tests $(TESTS) --jobs $(JOBS) \
	  --sim-build "$(VERILATOR) $(SIM_FLAGS)" $(SIM_LISTS) $(COV_OPTIONS) \
	  --top-params "$(PARAMS_small)" --build-dir build/coverage \
	  $(if $(COVERAGE_FROM),--from-test $(COVERAGE_FROM))

clean:
	rm -rf build

# Formatting of the RTL with the project's settings
format:
	verible-verilog-format --flagfile=rtl/verible.flags --inplace $(wildcard rtl/*.sv rtl/*/*.sv)

# ----------------------------------------------------------------------------
# Protocol models of the cell link (outside CI): each model must pass, and
# each copy with one rule undone must show its counterexample
# ----------------------------------------------------------------------------
model: | build
	python3 model/link/run_models.py --build build/model

# ----------------------------------------------------------------------------
# Scheduler quality at slot level
# ----------------------------------------------------------------------------
QUALITY_DIR = build/quality_$(BUILD)

quality: | build
	@mkdir -p $(QUALITY_DIR)/obj $(QUALITY_DIR)/run
	python3 -c 'import scipy' 2> /dev/null || python3 -m pip install --quiet scipy
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j 4 --top-module tb_quality \
	  $(PARAMS_$(BUILD)) -Mdir $(QUALITY_DIR)/obj -o sim \
	  -f rtl/mps_rtl.f -f rtl/mps_macros.f -f dv/quality/tb.f > $(QUALITY_DIR).build.log 2>&1
	$(QUALITY_DIR)/obj/sim +traffic=$(TRAFFIC) +load=$(LOAD) +slots=$(SLOTS) +seed=$(SEED) \
	  +out=$(QUALITY_DIR)/run
	python3 dv/quality/quality.py $(QUALITY_DIR)/run

# Scheduler variants in the model, same figures as the harness. ROWS picks
# table rows, RUNS single runs (row:d|u:seed), and REUSE=1 keeps the figures
# of runs already in the folder
STUDY_SEEDS ?= 7,1,2
ROWS        ?=
RUNS        ?=
REUSE       ?=
quality-study: | build
	python3 -c 'import scipy' 2> /dev/null || python3 -m pip install --quiet scipy
	python3 dv/quality/study.py --out build/quality_study --load $(LOAD) --slots $(SLOTS) \
	  --seeds $(STUDY_SEEDS) --jobs $(JOBS) --rows '$(ROWS)' --runs '$(RUNS)' \
	  $(if $(REUSE),--reuse)

# ----------------------------------------------------------------------------
# Proofs, each task of each .sby in its own folder under build/formal, up to
# JOBS at once
# ----------------------------------------------------------------------------
# The proofs share the cores with the simulation stages in CI, where a task
# takes up to four times its time on an idle machine, so each gets 90
# minutes. The link's crc_deep task took 55 minutes on a loaded machine.
FORMAL_TIMEOUT ?= 5400

# Tasks in the group regress of their .sby run only in make regress
# (FORMAL_SET=regress), every other task in make formal. A job without a
# task list is one task, single.
FORMAL_SET ?= landing
formal_tasks = awk -v set=$(FORMAL_SET) '/^\[tasks\]/ {t = 1; f = 1; next} /^\[/ {f = 0} \
                 f && NF && !/^\#/ {r = 0; for (i = 2; i <= NF; i++) if ($$i == "regress") r = 1; \
                 if (r == (set == "regress")) print $$1} \
                 END {if (!t && set != "regress") print "single"}'
FORMAL_JOBS    ?= dv/formal/fill/fill.sby \
                  dv/formal/ing/mps_ing.sby \
                  dv/formal/sel/sel.sby \
                  dv/formal/vbm/vbm_list.sby \
                  dv/formal/mark/mark.sby \
                  dv/formal/egr/egr.sby \
                  dv/formal/link/link.sby

define formal_task
job=$$1; task=$$2; name=$$(basename $$(dirname $$job))_$$(basename $$job .sby)_$$task; \
[ "$$task" = single ] && task=""; \
$(take_slot); \
start=$$(date +%s); \
if (cd $$(dirname $$job) && timeout $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/build/formal/$$name \
      $$(basename $$job) $$task) > build/formal_$$name.log 2>&1 \
   && grep -q "DONE (PASS" build/formal_$$name.log; \
then state=PASS; else state=FAIL; fi; \
times > build/formal_$$name.times; \
cpu=$$(tail -n 1 build/formal_$$name.times | tr ms "  " | awk "{print \$$1 * 60 + \$$2 + \$$3 * 60 + \$$4}"); \
echo "$$name $$state $$(( $$(date +%s) - start )) $$cpu" > build/formal_$$name.result
endef

formal:
	@rm -f build/formal_*.result
	@for job in $(FORMAL_JOBS); do \
	  for task in $$($(formal_tasks) $$job); do echo "$$job $$task"; done; \
	done | xargs -r -P $(JOBS) -L 1 sh -c '$(formal_task)' formal
	@pass=0; fail=0; \
	for job in $(FORMAL_JOBS); do \
	  for task in $$($(formal_tasks) $$job); do \
	    name=$$(basename $$(dirname $$job))_$$(basename $$job .sby)_$$task; \
	    read -r _ state seconds cpu < build/formal_$$name.result 2> /dev/null || { state=FAIL; seconds=-; cpu=-; }; \
	    echo "formal $$name $$state $$seconds s $$cpu CPU s"; \
	    if [ "$$state" = PASS ]; then pass=$$((pass+1)); \
	    else tail -20 build/formal_$$name.log 2> /dev/null; fail=$$((fail+1)); fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0 && test $$pass -gt 0

# ----------------------------------------------------------------------------
# Mutants (deliberate test bugs, each applied to a copy of rtl/)
# ----------------------------------------------------------------------------
# Every mutant builds its testbench anew for one short run, so its C++ is
# compiled without optimization, which took a third of the time
# MUTANT_PROOFS=only runs the rows proved by a miter, none the others
MUTANT_PROOFS ?= all

mutants:
	python3 dv/mutants/run.py --jobs $(JOBS) --sim-build "$(VERILATOR) $(SIM_FLAGS) -CFLAGS -O0" \
	  $(SIM_LISTS) --proofs $(MUTANT_PROOFS)

# ----------------------------------------------------------------------------
# Synthesis and timing at the slow corner (outside CI). Plain make synth takes
# every block of SYNTH_BLOCKS: the small build whole, the large build unit by
# unit, because the whole needs more memory than one run gets, and the cell
# link. BUILD alone takes the whole top of that build, and UNIT one unit
# through its wrapper under syn/wrap, which sizes its interfaces and gives it
# flat ports. The scheduler holds the weight tracker and the fill.
# ----------------------------------------------------------------------------
SYNTH_BLOCKS = small/mps_top large/mps_ing large/mps_vbm large/mps_egr large/mps_xbar \
               large/mps_csr large/mps_sched large/mps_link
SYNTH_ALL   := $(if $(filter undefined,$(origin UNIT)),$(filter file,$(origin BUILD)))
MACRO_NAMES  = $(basename $(notdir $(MACRO_MODELS)))
UNIT        ?= mps_top
SYNTH_TOP    = $(if $(filter mps_top,$(UNIT)),mps_top,$(patsubst mps_%,mps_syn_%,$(UNIT)))
SYNTH_LISTS  = rtl/mps_rtl.f $(if $(filter mps_top,$(UNIT)),,syn/mps_syn.f)
SYNTH_DIR    = build/synth_$(BUILD)/$(UNIT)
SYNTH_PARAMS = $(patsubst -G%,%,$(PARAMS_$(BUILD)))

ifneq ($(SYNTH_ALL),)
synth: | build
	@pass=0; fail=0; \
	for block in $(SYNTH_BLOCKS); do \
	  if $(MAKE) --no-print-directory synth BUILD=$${block%/*} UNIT=$${block#*/}; \
	  then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "synth: $$pass passed, $$fail failed"; test $$fail -eq 0
else
synth: | build
	@mkdir -p $(SYNTH_DIR)
	@$(call synth_run,$(SYNTH_TOP),$(SYNTH_LISTS),syn/mps_top.sdc,$(SYNTH_DIR),$(SYNTH_PARAMS)) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@$(call synth_figures,$(SYNTH_DIR)/synth.log)
	@if $(call synth_met,$(SYNTH_DIR)/synth.log); then echo "synth $(BUILD) $(UNIT) PASS"; \
	 else echo "synth $(BUILD) $(UNIT) FAIL"; exit 1; fi
endif

# ----------------------------------------------------------------------------
# Gate-level simulation (outside CI). The top of GLS_BUILD is synthesized as
# by make synth, then runs one top-level test (GLS_TEST) and the reset check
# of dv/gls, which starts from unknown state and requires every control
# output of mps_top to be known, in the second simulator with the kit's cell
# models and without timing.
# ----------------------------------------------------------------------------
GLS_BUILD   ?= small
GLS_TEST    ?= registers
GLS_DIR      = build/gls_$(GLS_BUILD)
GLS_NETLIST  = build/synth_$(GLS_BUILD)/mps_top/mps_top.v
RTL_SOURCES  = $(shell grep -v '^\s*//' rtl/mps_rtl.f)

# A netlist that misses the clock is removed, so that a later call does not
# take it as up to date
$(GLS_NETLIST): $(RTL_SOURCES) syn/mps_top.sdc
	$(MAKE) synth BUILD=$(GLS_BUILD) UNIT=mps_top || { rm -f $@; exit 1; }

# The netlist keeps the name mps_top_netlist, and dv/gls/mps_top.sv gives the
# testbenches the parameterized top that they instantiate.
gls: $(GLS_NETLIST) | build
	@mkdir -p $(GLS_DIR)
	@sed 's/^module mps_top(/module mps_top_netlist(/' $(GLS_NETLIST) > $(GLS_DIR)/mps_top_netlist.v
	@grep -q '^module mps_top_netlist(' $(GLS_DIR)/mps_top_netlist.v || \
	  { echo "gls FAIL: no module mps_top in $(GLS_NETLIST)"; exit 1; }
	@echo "+define+MPS_GATE_LEVEL" > $(GLS_DIR)/netlist.f
	@for f in rtl/mps_pkg.sv $(GLS_DIR)/mps_top_netlist.v dv/gls/mps_top.sv $(GLS_CELL_MODELS) \
	   $(MACRO_MODELS); do test -f $$f || { echo "gls FAIL: $$f missing"; exit 1; }; echo $$f; \
	 done >> $(GLS_DIR)/netlist.f
	python3 dv/run_tests.py --tests top gls --only top/$(GLS_TEST) gls/reset_x --jobs 1 \
	  --sim-run "$(GLS_SIM_RUN)" --file-list $(GLS_DIR)/netlist.f --plusargs +unknown_start \
	  --top-params "$(PARAMS_$(GLS_BUILD))" --build-dir $(GLS_DIR)/test

# ----------------------------------------------------------------------------
# Layout and equivalence (outside CI). Each block of syn/pnr/blocks.mk is
# synthesized, placed and routed at the slow and fast corners, proved equal
# to its RTL, and its reports are checked (PNR_BLOCKS=ing picks blocks).
# ----------------------------------------------------------------------------
include syn/pnr/blocks.mk
include tools/pnr.mk

PNR_DIR = build/pnr
pnr_util    = $(or $(PNR_UTIL_$(1)),$(PNR_UTIL_DEFAULT))
pnr_density = $(or $(PNR_DENSITY_$(1)),$(PNR_DENSITY_DEFAULT))
pnr_final   = $(call pnr_results,$(1),,,$(CURDIR)/$(PNR_DIR)/$(1))/6_final.v

.PHONY: pnr $(addprefix pnr-,$(PNR_BLOCKS)) $(addprefix pnr-equiv-,$(PNR_BLOCKS)) \
        $(addprefix pnr-check-,$(PNR_BLOCKS))

pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	python3 syn/pnr/check.py $(addprefix $(PNR_DIR)/,$(PNR_BLOCKS))

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%: | build
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "pnr $*: synthesis"
	@$(call pnr_synth,$(PNR_TOP_$*),$(PNR_PARAMS_$*),$(PNR_DIR)/$*/synth) \
	  > $(PNR_DIR)/$*/synth/synth.log 2>&1 || { tail -20 $(PNR_DIR)/$*/synth/synth.log; exit 1; }
	@echo "pnr $*: layout"
	@$(call pnr_layout,$*,$(PNR_TOP_$*),$(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v,$(CURDIR)/$(PNR_DIR)/$*,$(call pnr_util,$*),$(call pnr_density,$*)) \
	  > $(PNR_DIR)/$*/layout.log 2>&1 || { tail -30 $(PNR_DIR)/$*/layout.log; exit 1; }
	@echo "pnr $*: equivalence"
	@$(call pnr_equiv,$(PNR_TOP_$*),$(PNR_PARAMS_$*),$(PNR_DIR)/$*,$(call pnr_final,$*))
	@python3 syn/pnr/check.py $(PNR_DIR)/$*

$(addprefix pnr-equiv-,$(PNR_BLOCKS)): pnr-equiv-%:
	@$(call pnr_equiv,$(PNR_TOP_$*),$(PNR_PARAMS_$*),$(PNR_DIR)/$*,$(call pnr_final,$*))
	@python3 syn/pnr/check.py $(PNR_DIR)/$*

$(addprefix pnr-check-,$(PNR_BLOCKS)): pnr-check-%:
	@python3 syn/pnr/check.py $(PNR_DIR)/$*
