# ============================================================================
# Makefile : lint, elaboration, tests, proofs and quality runs
# ============================================================================

BUILD   ?= small
TRAFFIC ?= diagonal
LOAD    ?= 0.95
SLOTS   ?= 20000
SEED    ?= 7
JOBS    ?= $(shell nproc)

include tools/tools.mk

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
BUILDS        = small large
PARAMS_small  = -GNUM_PORTS=16 -GNUM_SEARCHERS=4 -GNUM_CELLS=512
PARAMS_large  = -GNUM_PORTS=64 -GNUM_SEARCHERS=8 -GNUM_CELLS=1024
MACRO_MODELS  = $(shell grep -v '^\s*//' rtl/mps_macros.f)

VERILATOR     = verilator
LINT_FLAGS    = --lint-only -Wall --top-module mps_top rtl/lint_waivers.vlt
SIM_FLAGS     = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -j 4 -O2
SIM_LISTS     = --file-list rtl/mps_rtl.f --file-list rtl/mps_macros.f --file-list rtl/mps_sva.f

TESTS ?= top sched fill vbm egr ing srch rnd grd wgt csr xbar ram

.PHONY: lint elab model-test test test-alt coverage formal quality quality-study mutants synth format clean

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	@pass=0; fail=0; \
	for b in $(BUILDS); do \
	  if $(VERILATOR) $(LINT_FLAGS) -f rtl/mps_$$b.f -f rtl/mps_macros.f -f rtl/mps_sva.f \
	       > build/lint_verilator_$$b.log 2>&1; \
	  then echo "lint verilator $$b PASS"; pass=$$((pass+1)); \
	  else echo "lint verilator $$b FAIL"; cat build/lint_verilator_$$b.log | head -40; fail=$$((fail+1)); fi; \
	  if slang --top mps_top -f rtl/mps_$$b.f -f rtl/mps_macros.f -f rtl/mps_sva.f \
	       > build/lint_slang_$$b.log 2>&1 && grep -q ' 0 errors, 0 warnings' build/lint_slang_$$b.log; \
	  then echo "lint slang $$b PASS"; pass=$$((pass+1)); \
	  else echo "lint slang $$b FAIL"; tail -40 build/lint_slang_$$b.log; fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

lint elab test test-alt coverage formal quality mutants: | build
build:
	@mkdir -p build

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	@pass=0; fail=0; \
	for b in $(BUILDS); do \
	  if $(ELAB_LINT) --top mps_top $(foreach f,$(MACRO_MODELS),$(ELAB_TRUSTED) $(f)) \
	       -f rtl/mps_$$b.f > build/elab_$$b.log 2>&1; \
	  then echo "elab $$b PASS"; pass=$$((pass+1)); \
	  else echo "elab $$b FAIL"; tail -40 build/elab_$$b.log; fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
model-test: | build
	@python3 model/test_model.py > build/model_test.log 2>&1; rc=$$?; cat build/model_test.log; \
	passed=$$(grep -c '^PASS' build/model_test.log); failed=$$(grep -c '^FAIL' build/model_test.log); \
	if [ $$rc -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0

test: model-test
	python3 dv/run_tests.py --tests $(TESTS) --jobs $(JOBS) \
	  --sim-build "$(VERILATOR) $(SIM_FLAGS)" $(SIM_LISTS) --top-params "$(PARAMS_$(BUILD))" \
	  --build-dir build/test_$(BUILD)

test-alt:
	python3 dv/run_tests.py --tests $(TESTS) --jobs $(JOBS) \
	  --sim-run "$(ALT_SIM_RUN)" $(SIM_LISTS) --top-params "$(PARAMS_$(BUILD))" \
	  --build-dir build/test_alt_$(BUILD)

# Line, branch and cover point coverage of the small build's runs
coverage:
	python3 dv/coverage/coverage.py --tests $(TESTS) --jobs $(JOBS) \
	  --sim-build "$(VERILATOR) $(SIM_FLAGS) --coverage-line --coverage-user" $(SIM_LISTS) \
	  --top-params "$(PARAMS_small)" --build-dir build/coverage

clean:
	rm -rf build

# Formatting of the RTL with the project's settings
format:
	verible-verilog-format --flagfile=rtl/verible.flags --inplace $(wildcard rtl/*.sv rtl/*/*.sv)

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
# Proofs, each .sby run in its own folder under build/formal
# ----------------------------------------------------------------------------
formal:
	@pass=0; fail=0; \
	for job in dv/formal/*/*.sby; do \
	  tasks=$$(awk '/^\[tasks\]/ {f = 1; next} /^\[/ {f = 0} f && NF {print $$1}' $$job); \
	  for task in $${tasks:-single}; do \
	    name=$$(basename $$(dirname $$job))_$$(basename $$job .sby)_$$task; \
	    [ "$$task" = single ] && task=""; \
	    if (cd $$(dirname $$job) && timeout 1200 sby -f -d $(CURDIR)/build/formal/$$name $$(basename $$job) $$task) \
	         > build/formal_$$name.log 2>&1 && grep -q 'DONE (PASS' build/formal_$$name.log; \
	    then echo "formal $$name PASS"; pass=$$((pass+1)); \
	    else echo "formal $$name FAIL"; tail -20 build/formal_$$name.log; fail=$$((fail+1)); fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# ----------------------------------------------------------------------------
# Mutants (deliberate test bugs, each applied to a copy of rtl/)
# ----------------------------------------------------------------------------
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS) --sim-build "$(VERILATOR) $(SIM_FLAGS)" $(SIM_LISTS)

# ----------------------------------------------------------------------------
# Synthesis and timing at the slow corner (outside CI), of the whole build or
# of one unit at the build's parameters (UNIT=mps_sched). A unit is taken
# through its wrapper under syn/wrap, which sizes its interfaces and gives it
# flat ports.
# ----------------------------------------------------------------------------
MACRO_NAMES  = $(basename $(notdir $(MACRO_MODELS)))
UNIT        ?= mps_top
SYNTH_TOP    = $(if $(filter mps_top,$(UNIT)),mps_top,$(patsubst mps_%,mps_syn_%,$(UNIT)))
SYNTH_LISTS  = rtl/mps_rtl.f $(if $(filter mps_top,$(UNIT)),,syn/mps_syn.f)
SYNTH_DIR    = build/synth_$(BUILD)/$(UNIT)
SYNTH_PARAMS = $(patsubst -G%,%,$(PARAMS_$(BUILD)))

synth: | build
	@mkdir -p $(SYNTH_DIR)
	@$(call synth_run,$(SYNTH_TOP),$(SYNTH_LISTS),syn/mps_top.sdc,$(SYNTH_DIR),$(SYNTH_PARAMS)) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@$(call synth_figures,$(SYNTH_DIR)/synth.log)
	@if $(call synth_met,$(SYNTH_DIR)/synth.log); then echo "synth $(BUILD) $(UNIT) PASS"; \
	 else echo "synth $(BUILD) $(UNIT) FAIL"; exit 1; fi
