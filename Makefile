SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-print-directory

NPROC := $(shell nproc 2>/dev/null || echo 2)
BUILD := $(CURDIR)/build
# the mutant runner points RTL_DIR at copies of rtl/
RTL_DIR ?= rtl
override RTL_DIR := $(abspath $(RTL_DIR))
export RTL_DIR
TEST_OUT ?= $(BUILD)/tests
override TEST_OUT := $(abspath $(TEST_OUT))
export TEST_OUT

include tools/tools.mk
export SIM SIM_FLAGS

# design and builds
TOP      := pcp_top
DESIGN_F := $(RTL_DIR)/pcp.f
MACROS_F := $(RTL_DIR)/macros/macros.f
COMMON_F := $(RTL_DIR)/common.f
WAIVERS  := $(RTL_DIR)/lint_waivers.vlt
BUILDS   := default small
PARAMS_default := N_SECTORS=16 N_CRYSTALS=2048
PARAMS_small   := N_SECTORS=4 N_CRYSTALS=512

# test registry
TESTS :=
KNOWN_FAIL :=
include $(sort $(wildcard dv/unit/*/tests.mk)) $(wildcard dv/top/tests.mk)
include dv/ecg/tests.mk
include dv/top_ecg/tests.mk
-include dv/known_failures.mk
include dv/formal/formal.mk

.PHONY: ci lint lint-common elab elab-common test test-one test-verilator mutants clean format format-check formal
# pattern targets stay off .PHONY, since make skips implicit rules for phony targets

# Every run of every step is a job of one make, so that the steps share the
# cores instead of each taking its own. The Verilator builds and the longest
# tests start first, since the run ends with the last of them. The mutant runner
# keeps its own pool of CI_MUTANT_JOBS and takes that many slots. A Verilator
# build holds one slot but compiles its C++ on VL_JOBS, which oversubscribes
# the cores for a few minutes at the start and shortens the longest chain, the
# build and then its tests. Each step's log is printed in order at the end, so
# test's count is still the closing line.
CI_MUTANT_JOBS := $(if $(filter 1 2 3,$(NPROC)),1,$(shell echo $$(( $(NPROC) / 4 ))))
CI_POOL := $(shell echo $$(( $(NPROC) - $(CI_MUTANT_JOBS) + 1 )))
CI_FIRST := top_ecg_leadoff_long top_ecg_refractory top_ecg_beats_1 top_ecg_beats_4 top_ecg_beats_2 \
            top_ecg_beats_3 top_wrap top_wrap_window
CI_JOBS = $(vl_binaries) $(addprefix run-test-,$(foreach t,$(CI_FIRST),$(filter $(t),$(TESTS)))) ci-mutants \
          $(addprefix run-vl-,$(VERILATOR_TESTS)) \
          $(addprefix run-test-,$(filter-out $(CI_FIRST),$(TEST_ORDER))) ci-lint ci-elab

ci:
	@rm -rf $(BUILD)/ci $(TEST_OUT) $(VL_OUT)/tests; mkdir -p $(BUILD)/ci $(TEST_OUT) $(VL_OUT)/tests
	@$(MAKE) -k -j$(CI_POOL) ci-jobs > $(BUILD)/ci/jobs.log 2>&1 || true
	@echo "=== make ci jobs (Verilator builds and runner messages)"; \
	cat $(BUILD)/ci/jobs.log; \
	failed=""; \
	for step in lint elab mutants; do \
	  echo "=== make $$step"; \
	  cat $(BUILD)/ci/$$step.log; \
	  [[ $$(cat $(BUILD)/ci/$$step.rc 2>/dev/null) == 0 ]] || failed="$$failed $$step"; \
	done; \
	echo "=== make test-verilator"; \
	tools/summarize.sh "$(VL_OUT)/tests" "$(VERILATOR_KNOWN_FAIL)" $(VERILATOR_TESTS) \
	  || failed="$$failed test-verilator"; \
	echo "=== make test"; \
	tools/summarize.sh "$(TEST_OUT)" "$(KNOWN_FAIL)" $(TESTS) || failed="$$failed test"; \
	if [[ -n "$$failed" ]]; then echo "ci: FAILED:$$failed" >&2; exit 1; fi

# lint
COMMON_TOPS := pcp_sync pcp_fifo pcp_ram_1p pcp_ram_2p pcp_divider
# mapped macro shapes
MACRO_SHAPES := 512x64 1024x64 2048x64 4096x16 2048x128

lint: lint-common $(addprefix lint-,$(BUILDS))

lint-common:
	@set -e; mkdir -p $(BUILD)/lint; \
	for t in $(COMMON_TOPS); do \
	  echo "lint $$t"; \
	  $(VERILATOR_LINT) -F $(COMMON_F) --top-module $$t; \
	  $(SLANG_LINT) -F $(COMMON_F) --top $$t; \
	done; \
	for s in $(MACRO_SHAPES); do \
	  d=$${s%x*}; w=$${s#*x}; echo "lint pcp_ram_1p SYNTHESIS $$s"; \
	  $(VERILATOR_LINT) -DSYNTHESIS -GDEPTH=$$d -GWIDTH=$$w -F $(MACROS_F) -F $(COMMON_F) --top-module pcp_ram_1p; \
	  $(SLANG_LINT) -DSYNTHESIS -G DEPTH=$$d -G WIDTH=$$w -F $(MACROS_F) -F $(COMMON_F) --top pcp_ram_1p; \
	done; \
	$(FORMAT_CHECK) $(wildcard rtl/common/*.sv rtl/macros/*.sv dv/common/*.sv dv/unit/common/*.sv)

lint-%:
	@echo "lint $(TOP) ($*: $(PARAMS_$*))"
	@test -f $(DESIGN_F) || { echo "lint: $(DESIGN_F) is missing" >&2; exit 1; }
	@test -f $(WAIVERS) || { echo "lint: $(WAIVERS) is missing" >&2; exit 1; }
	$(VERILATOR_LINT) $(addprefix -G,$(PARAMS_$*)) $(WAIVERS) -F $(DESIGN_F) --top-module $(TOP)
	$(SLANG_LINT) $(addprefix -G ,$(PARAMS_$*)) -F $(DESIGN_F) --top $(TOP)

# elaboration checks
elab: elab-common $(addprefix elab-,$(BUILDS))

elab-common:
	@set -e; mkdir -p $(BUILD)/elab; \
	for t in $(COMMON_TOPS); do \
	  echo "elab $$t"; \
	  $(ELAB) --top $$t -F $(MACROS_F) -F $(COMMON_F) > $(BUILD)/elab/common_$$t.log 2>&1 \
	    || { cat $(BUILD)/elab/common_$$t.log >&2; exit 1; }; \
	done; \
	for s in $(MACRO_SHAPES); do \
	  d=$${s%x*}; w=$${s#*x}; echo "elab pcp_ram_1p $$s"; \
	  $(ELAB) --top pcp_ram_1p -G DEPTH=$$d -G WIDTH=$$w -F $(MACROS_F) -F $(COMMON_F) \
	    > $(BUILD)/elab/common_ram_1p_$$s.log 2>&1 \
	    || { cat $(BUILD)/elab/common_ram_1p_$$s.log >&2; exit 1; }; \
	done

elab-%:
	@mkdir -p $(BUILD)/elab; rm -f $(BUILD)/elab/$*.v $(BUILD)/elab/$*.log
	@echo "elab $(TOP) ($*: $(PARAMS_$*))"
	@test -f $(DESIGN_F) || { echo "elab: $(DESIGN_F) is missing" >&2; exit 1; }
	@$(ELAB) --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) $(call ELAB_REPORT,$(BUILD)/elab/$*.v) \
	  -F $(MACROS_F) -F $(DESIGN_F) > $(BUILD)/elab/$*.log 2>&1 \
	  || { grep -E 'ERROR|Warning' $(BUILD)/elab/$*.log | head -40 >&2; echo "elab $*: FAILED (build/elab/$*.log)" >&2; exit 1; }
	@test -s $(BUILD)/elab/$*.v || { echo "elab $*: no report build/elab/$*.v" >&2; exit 1; }
	@echo "elab $*: clean (build/elab/$*.v)"

# tests
# the longest tests start first, so that none of them is left running alone
LONG_TESTS := top_ecg_leadoff_long top_ecg_refractory top_ecg_beats_1 top_ecg_beats_4 \
              top_ecg_beats_2 top_ecg_beats_3 top_wrap top_wrap_window top_ecg_clockfit \
              top_ecg_frontend top_reconfig_load top_adaptive_band top_throughput merge_stale_jump \
              top_missed_beats top_stress_8ns top_default_build top_stale_window top_random \
              top_reconfig_load_2 merge_wrap ecg_detect_1 ecg_detect_2 ecg_detect_3 ecg_detect_4
TEST_ORDER = $(foreach t,$(LONG_TESTS),$(filter $(t),$(TESTS))) $(filter-out $(LONG_TESTS),$(TESTS))

test:
	@rm -rf $(TEST_OUT); mkdir -p $(TEST_OUT)
	@$(MAKE) -k -j$(NPROC) $(addprefix run-test-,$(TEST_ORDER)) || true
	@tools/summarize.sh "$(TEST_OUT)" "$(KNOWN_FAIL)" $(TESTS)

run-test-%:
	@tools/run_test.sh '$*' '$($*_FILES)' '$($*_TOP)' '$(or $($*_SEED),1)' '$($*_ARGS)' $($*_RANDINIT) || true

# a test's own wall-clock limit (NAME_TIMEOUT) applies unless TEST_TIMEOUT is set
test-one:
	@test -n "$(T)" || { echo "usage: make test-one T=<name>" >&2; exit 2; }
	@test -n "$(filter $(T),$(TESTS))" || { echo "test-one: no test named $(T)" >&2; exit 2; }
	@mkdir -p $(TEST_OUT)
	@TEST_TIMEOUT=$${TEST_TIMEOUT:-$(or $($(T)_TIMEOUT),600)} \
	tools/run_test.sh '$(T)' '$($(T)_FILES)' '$($(T)_TOP)' '$(or $($(T)_SEED),1)' '$($(T)_ARGS)' $($(T)_RANDINIT); \
	rc=$$?; tools/summarize.sh --quiet "$(TEST_OUT)" "$(KNOWN_FAIL)" $(T); exit $$rc

# top-level tests under Verilator, against the same model
# Each set of -G parameters gets one build, shared by the tests that use it.
# A test that fails only there goes in VERILATOR_KNOWN_FAIL in
# dv/known_failures.mk, with its reason.
VERILATOR_TESTS := top_smoke top_random top_throughput top_registers
VL_OUT := $(BUILD)/verilator
VL_WAIVERS := $(CURDIR)/dv/top/verilator_waivers.vlt
VL_JOBS := $(if $(filter 1 2 3,$(NPROC)),$(NPROC),4)
vl_params = $(filter -G%,$($(1)_ARGS))
vl_binary = $(VL_OUT)/$(subst =,_,$(subst $(eval) ,,$($(1)_TOP)$(subst -G,.,$(call vl_params,$(1)))))/V$($(1)_TOP)
vl_binaries = $(sort $(foreach t,$(VERILATOR_TESTS),$(call vl_binary,$(t))))
vl_first = $(firstword $(foreach t,$(VERILATOR_TESTS),$(if $(filter $(1),$(call vl_binary,$(t))),$(t))))

# the failed checks of a failed run are printed, so that the CI log keeps them
test-verilator:
	@rm -rf $(VL_OUT)/tests; mkdir -p $(VL_OUT)/tests
	@$(MAKE) -k -j2 $(addprefix run-vl-,$(VERILATOR_TESTS)) || true
	@for t in $(VERILATOR_TESTS); do \
	  [[ $$(cat $(VL_OUT)/tests/$$t.rc 2>/dev/null) == 0 ]] && continue; \
	  echo "--- $$t"; \
	  grep -E -A12 'CHECK FAILED|TEST FAILED|%Error|timeout|no TEST PASSED|mismatch' $(VL_OUT)/tests/$$t.log 2>/dev/null | head -40; \
	done; true
	@tools/summarize.sh "$(VL_OUT)/tests" "$(VERILATOR_KNOWN_FAIL)" $(VERILATOR_TESTS)

# the testbench is built without optimization, so its runs get a longer limit
run-vl-%: export TEST_TIMEOUT := 1200

.SECONDEXPANSION:
run-vl-%: $$(call vl_binary,$$*)
	@TEST_OUT=$(VL_OUT)/tests tools/run_verilator_test.sh '$*' '$<' '$(or $($*_SEED),1)' \
	  '$(filter-out -G%,$($*_ARGS))' || true

# a build that fails leaves no binary, so its tests fail as build failures
define vl_build
$(call vl_binary,$(1)): FORCE
	@mkdir -p $$(@D); echo "verilator build $$(notdir $$(@D))"
	@$(VERILATOR_BUILD) -j $(VL_JOBS) $(call vl_params,$(1)) $(VL_WAIVERS) -F $($(1)_FILES) --top-module $($(1)_TOP) \
	  -Mdir $$(@D) -o $$(@F) > $$(@D).log 2>&1 \
	  || { rm -f $$@; tail -20 $$(@D).log >&2; echo "verilator build $$(notdir $$(@D)): FAILED" >&2; }
endef
$(foreach b,$(vl_binaries),$(eval $(call vl_build,$(call vl_first,$(b)))))

.PHONY: FORCE
FORCE:

# the jobs of make ci, read here because their lists are set above; a step runs
# alone in its own make, without the pool's job slots, so that its log keeps its order
.PHONY: ci-jobs ci-lint ci-elab ci-mutants
ci-jobs: $(CI_JOBS)

ci-lint ci-elab ci-mutants: ci-%:
	@MAKEFLAGS= $(MAKE) $* MUTANT_JOBS=$(CI_MUTANT_JOBS) > $(BUILD)/ci/$*.log 2>&1; echo $$? > $(BUILD)/ci/$*.rc

# mutants
mutants:
	@dv/mutants/run.sh dv/mutants/mutants.tsv

# synthesis
# The units are the modules that pcp_top instantiates. make synth keeps each as
# a module of the whole design and breaks the figures down by instance, and
# make synth-units synthesizes each alone. Units in SYNTH_BOXED stay out of the
# whole design as black boxes, and unit runs in SYNTH_KNOWN_FAIL are expected
# to fail; syn/known_failures.mk gives the reasons.
SYNTH_UNITS := ${shell awk '/^ *pcp_[a-z0-9_]+ +(u_|.[(])/ { print $$1 }' $(RTL_DIR)/top/pcp_top.sv | sort -u}
SYNTH_BOXED :=
SYNTH_KNOWN_FAIL :=
-include syn/known_failures.mk

.PHONY: synth synth-units
synth:
	@test -f $(DESIGN_F) || { echo "synth: $(DESIGN_F) is missing" >&2; exit 1; }
	@test -n "$(SYNTH_UNITS)" || { echo "synth: no units found in pcp_top" >&2; exit 1; }
	@failed=""; \
	$(foreach b,$(BUILDS),echo "synth $(TOP) ($(b): $(PARAMS_$(b)))"; \
	  SYNTH_KEEP="$(filter-out $(SYNTH_BOXED),$(SYNTH_UNITS))" SYNTH_BOXES="$(SYNTH_BOXED)" \
	  $(call SYNTH_RUN,$(BUILD)/synth/$(b),$(TOP),syn/$(TOP).sdc,$(DESIGN_F),$(PARAMS_$(b))) \
	  || failed="$$failed $(b)"; \
	  tools/synth_table.sh --units $(BUILD)/synth/$(b) "$(SYNTH_BOXED)";) \
	if [[ -n "$$failed" ]]; then echo "synth: FAILED:$$failed" >&2; exit 1; fi

synth-units:
	@test -n "$(SYNTH_UNITS)" || { echo "synth-units: no units found in pcp_top" >&2; exit 1; }
	@failed=""; \
	$(foreach b,$(BUILDS),$(foreach u,$(SYNTH_UNITS),echo "synth $(u) ($(b): $(PARAMS_$(b)))"; \
	  $(call SYNTH_RUN,$(BUILD)/synth/units/$(b)/$(u),$(u),syn/pcp_unit.sdc,$(DESIGN_F),$(PARAMS_$(b))) \
	  || failed="$$failed $(b)/$(u)";)) \
	status=0; \
	$(foreach b,$(BUILDS),tools/synth_table.sh --alone $(BUILD)/synth/units/$(b) "$(SYNTH_KNOWN_FAIL)" $(SYNTH_UNITS) \
	  || status=1;) \
	if [[ -n "$$failed" ]]; then echo "synth-units: missed the clock or stopped:$$failed" >&2; fi; \
	exit $$status

# format and clean
FORMAT_FILES = $(shell git ls-files '*.sv' 2>/dev/null)
format:
	$(FORMAT) --inplace $(FORMAT_FILES)
format-check:
	$(FORMAT_CHECK) $(FORMAT_FILES)

clean:
	rm -rf build
