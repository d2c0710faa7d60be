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
# the stated clock (64 MHz), against which synthesis and layout check the
# period of their constraints
export CLOCK_PERIOD := 15.625

# test registry
# LONG_RUN takes the same variables as TESTS. Its tests are too long for
# make ci and run in make long before every release.
TESTS :=
LONG_RUN :=
KNOWN_FAIL :=
COVER_KNOWN_MISS :=
include $(sort $(wildcard dv/unit/*/tests.mk)) $(wildcard dv/top/tests.mk)
include dv/ecg/tests.mk
include dv/top_ecg/tests.mk
-include dv/known_failures.mk
include dv/formal/formal.mk
NETLIST_BUILD := small
include dv/netlist/tests.mk

.PHONY: ci lint lint-common elab elab-common test test-one long test-verilator coverage formal mutants clean \
        format format-check
# pattern targets stay off .PHONY, since make skips implicit rules for phony targets

# Every run of every step is a job of one make, so that the steps share the
# cores instead of each taking its own. The Verilator builds and the longest
# tests start first, since the run ends with the last of them. The mutant runner
# keeps its own pool of CI_MUTANT_JOBS (at most 2) and takes that many slots. A Verilator
# build holds one slot but compiles its C++ on VL_JOBS, which oversubscribes
# the cores for a few minutes at the start and shortens the longest chain, the
# build and then its tests. Each step's log is printed in order at the end,
# then the processor time of each step, so test's count is still the closing
# line.
CI_MUTANT_JOBS := $(if $(filter 1 2 3,$(NPROC)),1,2)
CI_POOL := $(shell echo $$(( $(NPROC) - $(CI_MUTANT_JOBS) + 1 )))
CI_JOBS = $(vl_binaries) $(cov_binaries) $(addprefix run-test-,$(filter $(SLOW_FIRST),$(TEST_ORDER))) \
          ci-mutants ci-formal $(addprefix run-vl-,$(VERILATOR_TESTS)) $(addprefix run-cov-,$(COVER_TESTS)) \
          $(addprefix run-test-,$(filter-out $(SLOW_FIRST),$(TEST_ORDER))) ci-lint ci-elab ci-coverage

ci:
	@rm -rf $(BUILD)/ci $(BUILD)/mutants $(TEST_OUT) $(VL_OUT)/tests $(COV_OUT); \
	mkdir -p $(BUILD)/ci $(TEST_OUT) $(VL_OUT)/tests $(COV_OUT)/tests
	@$(MAKE) -k -j$(CI_POOL) ci-jobs > $(BUILD)/ci/jobs.log 2>&1 || true
	@echo "=== make ci jobs (Verilator builds and runner messages)"; \
	cat $(BUILD)/ci/jobs.log; \
	failed=""; \
	for step in lint elab mutants formal coverage; do \
	  echo "=== make $$step"; \
	  cat $(BUILD)/ci/$$step.log; \
	  [[ $$(cat $(BUILD)/ci/$$step.rc 2>/dev/null) == 0 ]] || failed="$$failed $$step"; \
	done; \
	echo "=== make test-verilator"; \
	tools/summarize.sh "$(VL_OUT)/tests" "$(VERILATOR_KNOWN_FAIL)" $(VERILATOR_TESTS) \
	  || failed="$$failed test-verilator"; \
	echo "=== processor time"; \
	dv/step_time.sh "lint=$(BUILD)/ci/lint.cpu" "elab=$(BUILD)/ci/elab.cpu" \
	  "mutants=$(BUILD)/ci/mutants.cpu $$(sed 's/^/-/' $(BUILD)/mutants/baseline/shared.txt 2>/dev/null | tr '\n' ' ')" \
	  "formal=$(BUILD)/ci/formal.cpu" \
	  "coverage=$(addsuffix .cpu,$(cov_dirs)) $(addprefix $(COV_OUT)/tests/,$(addsuffix .cpu,$(COVER_TESTS))) $(BUILD)/ci/coverage.cpu" \
	  "test-verilator=$(addsuffix .cpu,$(vl_dirs)) $(addprefix $(VL_OUT)/tests/,$(addsuffix .cpu,$(VERILATOR_TESTS)))" \
	  "test=$(addprefix $(TEST_OUT)/,$(addsuffix .cpu,$(TESTS)))"; \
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
SLOW_FIRST := top_ecg_leadoff_long top_ecg_refractory top_ecg_reconfig top_ecg_reconfig_lead \
              top_ecg_beats_1 top_ecg_beats_4 top_ecg_beats_2 top_ecg_beats_3 top_wrap top_wrap_window \
              top_reconfig_load_2 top_reconfig_load_3 top_reconfig_load_4 top_commit_tm_full \
              top_ecg_clockfit top_ecg_frontend top_reconfig_load top_adaptive_band top_throughput \
              merge_stale_jump top_missed_beats top_stress_8ns top_default_build top_stale_window \
              top_random merge_wrap ecg_detect_1 ecg_detect_2 ecg_detect_3 ecg_detect_4
run_order = $(foreach t,$(SLOW_FIRST),$(filter $(t),$(1))) $(filter-out $(SLOW_FIRST),$(1))
TEST_ORDER = $(call run_order,$(TESTS))

test:
	@rm -rf $(TEST_OUT); mkdir -p $(TEST_OUT)
	@$(MAKE) -k -j$(NPROC) $(addprefix run-test-,$(TEST_ORDER)) || true
	@dv/step_time.sh "test=$(addprefix $(TEST_OUT)/,$(addsuffix .cpu,$(TESTS)))"
	@tools/summarize.sh "$(TEST_OUT)" "$(KNOWN_FAIL)" $(TESTS)

# The cycle watchdog of each testbench ends a run that goes on too long. The
# wall-clock limit only guards against a hung simulator, so it lies far above a
# run's time on a loaded machine: a test's own NAME_TIMEOUT, else TIMEOUT_GUARD,
# unless TEST_TIMEOUT is set.
TIMEOUT_GUARD := 600
run-test-%:
	@TEST_TIMEOUT=$${TEST_TIMEOUT:-$(or $($*_TIMEOUT),$(TIMEOUT_GUARD))} \
	tools/run_test.sh '$*' '$($*_FILES)' '$($*_TOP)' '$(or $($*_SEED),1)' '$($*_ARGS)' $($*_RANDINIT) || true

test-one:
	@test -n "$(T)" || { echo "usage: make test-one T=<name>" >&2; exit 2; }
	@test -n "$(filter $(T),$(TESTS) $(LONG_RUN))" || { echo "test-one: no test named $(T)" >&2; exit 2; }
	@mkdir -p $(TEST_OUT)
	@TEST_TIMEOUT=$${TEST_TIMEOUT:-$(or $($(T)_TIMEOUT),$(TIMEOUT_GUARD))} \
	tools/run_test.sh '$(T)' '$($(T)_FILES)' '$($(T)_TOP)' '$(or $($(T)_SEED),1)' '$($(T)_ARGS)' $($(T)_RANDINIT); \
	rc=$$?; tools/summarize.sh --quiet "$(TEST_OUT)" "$(KNOWN_FAIL)" $(T); exit $$rc

# Runs too long for make ci, run before every release. The sub-make gets its
# own TEST_OUT, so the tests' arguments that name it point into build/long. Its
# runs of a few minutes get a guard of an hour, since a loaded machine can
# stretch them several times over.
LONG_OUT := $(BUILD)/long
long:
	@test -n "$(LONG_RUN)" || { echo "long: no tests registered with LONG_RUN" >&2; exit 1; }
	@rm -rf $(LONG_OUT); mkdir -p $(LONG_OUT)
	@$(MAKE) -k -j$(NPROC) TEST_OUT=$(LONG_OUT) TIMEOUT_GUARD=3600 $(addprefix run-test-,$(call run_order,$(LONG_RUN))) || true
	@tools/summarize.sh "$(LONG_OUT)" "$(KNOWN_FAIL)" $(LONG_RUN); rc=$$?; \
	$(foreach t,$(LONG_RUN),$(foreach p,$(call cover_required,$(t)),\
	  echo "$(t): $$(grep -h -m1 'cover point $(p) hits' $(LONG_OUT)/$(t).log || echo 'cover point $(p) not hit')";)) \
	dv/step_time.sh "long=$(addprefix $(LONG_OUT)/,$(addsuffix .cpu,$(LONG_RUN)))"; exit $$rc

# Verilator
# The top-level tests below run against the same model as in make test, on one
# build of the 4-sector testbench with line, branch and user coverage, which
# make coverage then reads. A test that fails only there goes in
# VERILATOR_KNOWN_FAIL in dv/known_failures.mk, with its reason.
VERILATOR_TESTS := top_smoke top_random top_registers
VL_OUT := $(BUILD)/verilator
VL_WAIVERS := $(CURDIR)/dv/top/verilator_waivers.vlt $(CURDIR)/dv/unit/verilator_waivers.vlt
VL_JOBS := $(if $(filter 1 2 3,$(NPROC)),$(NPROC),4)
# With the coverage counters, Verilator flags a path through pcp_coinc_fifo2 as
# circular (UNOPTFLAT, a speed warning), which the build without them did not.
# make lint checks the design without them.
VL_COVERAGE := --coverage-line --coverage-user -Wno-UNOPTFLAT
vl_args = $(subst -G ,-G,$($(1)_ARGS))
vl_params = $(filter -G%,$(call vl_args,$(1)))
vl_plusargs = $(filter-out -G%,$(call vl_args,$(1)))
vl_dir = $(VL_OUT)/$(subst =,_,$(subst $(eval) ,,$(basename $(notdir $($(1)_FILES))).$($(1)_TOP)$(subst -G,.,$(call vl_params,$(1)))))
vl_binary = $(call vl_dir,$(1))/V$($(1)_TOP)
vl_binaries = $(sort $(foreach t,$(VERILATOR_TESTS),$(call vl_binary,$(t))))
vl_dirs = $(sort $(foreach t,$(VERILATOR_TESTS),$(call vl_dir,$(t))))

# the failed checks of a failed run are printed, so that the CI log keeps them
test-verilator:
	@rm -rf $(VL_OUT)/tests; mkdir -p $(VL_OUT)/tests
	@$(MAKE) -k -j2 $(addprefix run-vl-,$(VERILATOR_TESTS)) || true
	@$(call vl_failures,$(VL_OUT)/tests,$(VERILATOR_TESTS))
	@tools/summarize.sh "$(VL_OUT)/tests" "$(VERILATOR_KNOWN_FAIL)" $(VERILATOR_TESTS)

vl_failures = for t in $(2); do \
	  [[ $$(cat $(1)/$$t.rc 2>/dev/null) == 0 ]] && continue; \
	  echo "--- $$t"; \
	  grep -E -A12 'CHECK FAILED|TEST FAILED|%Error|timeout|no TEST PASSED|mismatch' $(1)/$$t.log 2>/dev/null | head -40; \
	done; true

# the testbench is built without optimization, so its runs get a longer limit
run-vl-% run-cov-%: export TEST_TIMEOUT := 1200

.SECONDEXPANSION:
run-vl-%: $$(call vl_binary,$$*)
	@TEST_OUT=$(VL_OUT)/tests tools/run_verilator_test.sh '$*' '$<' '$(or $($*_SEED),1)' \
	  '$(call vl_plusargs,$*) +verilator+coverage+file+$(VL_OUT)/tests/$*.dat' || true

run-cov-%: $$(call vl_binary,$$*)
	@TEST_OUT=$(COV_OUT)/tests tools/run_verilator_test.sh '$*' '$<' '$(or $($*_SEED),1)' \
	  '$(call vl_plusargs,$*) +verilator+coverage+file+$(COV_OUT)/tests/$*.dat' || true

# coverage
# Line and branch coverage of the RTL from the Verilator runs: the top-level
# tests of make test-verilator and the unit tests in COVER_TESTS. Each unit
# testbench is built once for each set of -G parameters that its tests use.
# Exclusions, each with its reason, are in dv/coverage/exclusions.txt. The
# cover points of the test plan (doc/test_plan.rst) add the hits that the
# top-level runs of make test print into TEST_OUT, which make ci runs first and
# make coverage alone reads as it finds them. Points that no run hits are in
# COVER_KNOWN_MISS in dv/known_failures.mk. The two merge tests share the
# 4-sector build of the merge testbench, about 4 processor minutes, and lift the
# merge's branches above the target that the top-level runs alone miss. The
# coincidence tests do the same for that unit on one build of its testbench
# (4 to 6 processor minutes) and take about a minute to run.
COV_OUT := $(BUILD)/coverage
COVER_TESTS := ecg_frames ecg_frames_slow ecg_fit ecg_leadoff ecg_reset ecg_gap ecg_boundary \
               ecg_reenable rwave_refractory rwave_leadoff beat_missed beat_adaptive_band beat_leadoff \
               dma_ring_contents dma_ring_contents_alternate dma_flush_realign dma_ring_full \
               dma_error_outstanding dma_full_rate dma_half_ready_rate dma_enable_disable \
               dma_reset_midtraffic dma_ring_large \
               config_registers config_commit config_table config_irq config_reset \
               ingress_random_disorder ingress_watermarks_only ingress_watermark_offset ingress_forced_release \
               ingress_equal_times ingress_time_wrap ingress_bank_swap_tags \
               ingress_range_check ingress_invalid_kinds ingress_late_commit ingress_stale_rejoin \
               ingress_stale_long_silence ingress_merge_backpressure ingress_table_access \
               ingress_reset_mid_traffic merge_unused_leaves_4 merge_rejoin_race \
               coinc_credit_return_dropped coinc_hold_pass coinc_hold_pass_slow coinc_hold_pass_idle \
               coinc_epoch_commit coinc_token_stall coinc_dm01_nine_openers coinc_dm01_eleven_openers \
               coinc_dm01_sixteen_openers coinc_dm02_delay_places coinc_dm03_burst_close
cov_binaries = $(sort $(foreach t,$(COVER_TESTS),$(call vl_binary,$(t))))
cov_dirs = $(sort $(foreach t,$(COVER_TESTS),$(call vl_dir,$(t))))
# A run of make long that names points in +cover_required= fails unless it hits
# them, so make coverage does not fail on those points.
comma := ,
cover_required = $(subst $(comma), ,$(patsubst +cover_required=%,%,$(filter +cover_required=%,$($(1)_ARGS))))
COVER_LONG = $(sort $(foreach t,$(LONG_RUN),$(call cover_required,$(t))))
COVER_REPORT = dv/coverage/report.py --out $(COV_OUT) --exclusions dv/coverage/exclusions.txt \
               --points dv/top/tb_top_cover.sv --logs $(TEST_OUT) \
               --known-miss "$(COVER_KNOWN_MISS)" --long "$(COVER_LONG)" --known-fail "$(VERILATOR_KNOWN_FAIL)" \
               $(addprefix $(VL_OUT)/tests/,$(VERILATOR_TESTS)) $(addprefix $(COV_OUT)/tests/,$(COVER_TESTS))

$(addprefix run-cov-,$(filter $(RWAVE_TESTS),$(COVER_TESTS))): $(RWAVE_VECTORS)

coverage:
	@rm -rf $(VL_OUT)/tests $(COV_OUT); mkdir -p $(VL_OUT)/tests $(COV_OUT)/tests
	@$(MAKE) -k -j$(NPROC) $(addprefix run-vl-,$(VERILATOR_TESTS)) $(addprefix run-cov-,$(COVER_TESTS)) || true
	@$(call vl_failures,$(COV_OUT)/tests,$(COVER_TESTS))
	@$(COVER_REPORT)

# A build that fails leaves no binary, so its tests fail as build failures.
# Its processor time goes to DIR.cpu. The testbenches of VL_O1_FILES are built
# at -O1, where their runs are far cheaper (tools/tools.mk).
VL_O1_FILES := dv/unit/rwave/rwave.f
define vl_build
$(call vl_binary,$(1)): VL_OPT := $(if $(filter $(VL_O1_FILES),$($(1)_FILES)),-O1,-O0)
$(call vl_binary,$(1)): FORCE
	@mkdir -p $$(@D); echo "verilator build $$(notdir $$(@D))"
	@( $$(VERILATOR_BUILD) -j $(VL_JOBS) $(VL_COVERAGE) $(call vl_params,$(1)) $(VL_WAIVERS) -F $($(1)_FILES) \
	  --top-module $($(1)_TOP) -Mdir $$(@D) -o $$(@F) > $$(@D).log 2>&1; rc=$$$$?; \
	  times > $$(@D).times; tail -n 1 $$(@D).times > $$(@D).cpu; rm -f $$(@D).times; exit $$$$rc ) \
	  || { rm -f $$@; tail -20 $$(@D).log >&2; echo "verilator build $$(notdir $$(@D)): FAILED" >&2; }
endef
vl_first = $(firstword $(foreach t,$(VERILATOR_TESTS) $(COVER_TESTS),$(if $(filter $(1),$(call vl_binary,$(t))),$(t))))
$(foreach b,$(sort $(vl_binaries) $(cov_binaries)),$(eval $(call vl_build,$(call vl_first,$(b)))))

.PHONY: FORCE
FORCE:

# the jobs of make ci, read here because their lists are set above; a step runs
# alone in its own make, without the pool's job slots, so that its log keeps
# its order, and its processor time goes to build/ci/STEP.cpu
.PHONY: ci-jobs ci-lint ci-elab ci-mutants ci-formal ci-coverage
ci-jobs: $(CI_JOBS)

# the formal checks run three at a time, since the pairing check alone takes
# about ten minutes
CI_STEP_JOBS_formal := -j3
# The mutant runner takes its runs of make test's tests on rtl/ from make test,
# and makes any that has not run yet there, once, for both (dv/mutants/README.rst).
ci-jobs: export TEST_ONCE := 1
CI_STEP_ARGS_mutants = MUTANT_BASELINE_OUT=$(TEST_OUT) MUTANT_BASELINE_TESTS='$(TESTS)'
ci-lint ci-elab ci-mutants ci-formal: ci-%:
	@( MAKEFLAGS= $(MAKE) $(CI_STEP_JOBS_$*) $* MUTANT_JOBS=$(CI_MUTANT_JOBS) $(CI_STEP_ARGS_$*) \
	  > $(BUILD)/ci/$*.log 2>&1; echo $$? > $(BUILD)/ci/$*.rc; \
	  times > $(BUILD)/ci/$*.times ); tail -n 1 $(BUILD)/ci/$*.times > $(BUILD)/ci/$*.cpu

ci-coverage: $(addprefix run-vl-,$(VERILATOR_TESTS)) $(addprefix run-cov-,$(COVER_TESTS)) \
             $(addprefix run-test-,$(TESTS))
	@( $(call vl_failures,$(COV_OUT)/tests,$(COVER_TESTS)) > $(BUILD)/ci/coverage.log; \
	  $(COVER_REPORT) >> $(BUILD)/ci/coverage.log 2>&1; echo $$? > $(BUILD)/ci/coverage.rc; \
	  times > $(BUILD)/ci/coverage.times ); tail -n 1 $(BUILD)/ci/coverage.times > $(BUILD)/ci/coverage.cpu

# mutants
mutants:
	@dv/mutants/run.sh dv/mutants/mutants.tsv

# synthesis
# The units are the modules that pcp_top instantiates. make synth keeps each as
# a module of the whole design and breaks the figures down by instance, and
# make synth-units synthesizes each alone. Units in SYNTH_BOXED stay out of the
# whole design as black boxes, and unit runs in SYNTH_KNOWN_FAIL are expected
# to fail; syn/known_failures.mk gives the reasons.
SYNTH_UNITS := ${shell awk '/^[ \t]*pcp_[a-z0-9_]+[ \t]*(#|[a-z0-9_]+[ \t]*\()/ { sub(/#.*/, "", $$1); print $$1 }' $(RTL_DIR)/top/pcp_top.sv | sort -u}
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
	@if [[ -n "$(strip $(SYNTH_BOXED))" ]]; then \
	  echo "synth: FAILED: $(strip $(SYNTH_BOXED)) left out as black boxes" >&2; exit 1; fi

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

# netlist checks
# Release checks of the small build's netlist, outside make ci, which make pnr
# also runs. The netlist is synthesized again when a file of rtl/, the
# synthesis script or syn/pcp_top.sdc is newer, and a missed clock does not
# stop the checks. netlist-smoke runs top_smoke on it and netlist-reset starts
# it from unknown values and checks its control outputs.
# The two fault targets run the same tests on a copy of the netlist with a
# deliberate fault (dv/netlist/fault.py) and pass only when the test fails on
# it by the failed check named in CATCH.
NETLIST_SYNTH := $(BUILD)/synth/$(NETLIST_BUILD)
NETLIST_OUT := $(BUILD)/netlist
NETLIST_GATES := $(NETLIST_OUT)/gates
# the WATERMARK bit of IRQ_STATUS, which holds until it is cleared, and one bit
# of the first entry of the DMA writer's word queue
RESET_FAULT := pcp_config_gates irq_status_r[0]
LISTMODE_FAULT := pcp_dma_writer_gates u_pack.u_in_fifo.mem_q[0][5]

.PHONY: netlist-prepare netlist-smoke netlist-reset netlist-smoke-fault netlist-reset-fault

$(NETLIST_SYNTH)/$(TOP).v: $(shell git ls-files rtl 2>/dev/null) syn/$(TOP).sdc tools/synth.sh tools/synth.tcl
	@echo "synth $(TOP) ($(NETLIST_BUILD): $(PARAMS_$(NETLIST_BUILD)))"
	@SYNTH_KEEP="$(SYNTH_UNITS)" SYNTH_BOXES= \
	  $(call SYNTH_RUN,$(NETLIST_SYNTH),$(TOP),syn/$(TOP).sdc,$(DESIGN_F),$(PARAMS_$(NETLIST_BUILD))); \
	  rc=$$?; if (( rc > 1 )); then rm -f $@; exit 1; fi

netlist-prepare: $(NETLIST_GATES)/pcp_top_gates.v

# a netlist that a run of make synth made with units left out as black boxes
# is refused
$(NETLIST_GATES)/pcp_top_gates.v: $(NETLIST_SYNTH)/$(TOP).v dv/netlist/prepare.sh $(RTL_DIR)/top/$(TOP).sv $(DESIGN_F)
	@modules=$$(awk '$$1 == "module" { name = $$2; sub(/\(.*/, "", name); sub(/(__[0-9a-f]+|[$$][0-9]+)$$/, "", name); print name }' $<); \
	for unit in $(SYNTH_UNITS); do \
	  grep -qx "$$unit" <<< "$$modules" || { echo "netlist: $< has no $$unit" >&2; exit 1; }; \
	done
	@dv/netlist/prepare.sh $< $(NETLIST_GATES) $(PARAMS_$(NETLIST_BUILD))

netlist-smoke netlist-reset: netlist-%: netlist-prepare
	@mkdir -p $(NETLIST_OUT)/tests
	@NETLIST_DIR=$(NETLIST_GATES) $(MAKE) run-test-netlist_$* TEST_OUT=$(NETLIST_OUT)/tests
	@tools/summarize.sh "$(NETLIST_OUT)/tests" "" netlist_$*; rc=$$?; \
	dv/step_time.sh "netlist_$*=$(NETLIST_OUT)/tests/netlist_$*.cpu"; exit $$rc

# any test of tb_top on the netlist, with its own arguments; a test of another
# build stops at the parameter check of dv/netlist/pcp_top_probed.sv
netlist-test-%: netlist-prepare
	@mkdir -p $(NETLIST_OUT)/tests
	@test -n "$(filter $*,$(TESTS) $(LONG_RUN))" && [[ "$($*_TOP)" == tb_top ]] \
	  || { echo "netlist-test: $* is no test of tb_top" >&2; exit 2; }
	@NETLIST_DIR=$(NETLIST_GATES) TEST_OUT=$(NETLIST_OUT)/tests TEST_TIMEOUT=$(netlist_smoke_TIMEOUT) \
	  tools/run_test.sh 'netlist_$*' dv/netlist/tb_top_netlist.f tb_top '$(or $($*_SEED),1)' \
	  '$($*_ARGS) $(GATE_SIM_ARGS)' || true
	@tools/summarize.sh "$(NETLIST_OUT)/tests" "" netlist_$*; rc=$$?; \
	dv/step_time.sh "netlist_$*=$(NETLIST_OUT)/tests/netlist_$*.cpu"; exit $$rc

netlist-smoke-fault: FAULT = invert $(LISTMODE_FAULT)
netlist-smoke-fault: CATCH = CHECK FAILED: list-mode words equal the model
netlist-reset-fault: FAULT = drop-reset $(RESET_FAULT)
netlist-reset-fault: CATCH = CHECK FAILED: o_irq x
netlist-smoke-fault netlist-reset-fault: netlist-%-fault: netlist-prepare
	@dv/netlist/fault.py $(word 1,$(FAULT)) $(NETLIST_GATES) $(NETLIST_OUT)/$*_fault \
	  '$(word 2,$(FAULT))' '$(word 3,$(FAULT))'
	@mkdir -p $(NETLIST_OUT)/faults
	@NETLIST_DIR=$(NETLIST_OUT)/$*_fault $(MAKE) run-test-netlist_$* TEST_OUT=$(NETLIST_OUT)/faults
	@log=$(NETLIST_OUT)/faults/netlist_$*.log; rc=$$(cat $(NETLIST_OUT)/faults/netlist_$*.rc); \
	if [[ $$rc == 1 ]] && grep -q '$(CATCH)' $$log; then \
	  echo "netlist-$*-fault: caught by $$(grep -c 'CHECK FAILED' $$log) failed checks, the first:"; \
	  grep -m1 'CHECK FAILED' $$log; \
	else \
	  echo "netlist-$*-fault: NOT caught, no '$(CATCH)' (run result $$rc, $$log)" >&2; exit 1; \
	fi
	@dv/step_time.sh "$*_fault=$(NETLIST_OUT)/faults/netlist_$*.cpu"

# layout
# Every unit that pcp_top instantiates is laid out alone in the small build,
# from syn/layout, and its routed netlist is checked against its RTL. The
# units run smallest first, and a unit that PNR_ORDER lacks runs last. The
# release checks of the small build's synthesized netlist follow. A run of
# fewer units than pcp_top has prints their table but fails.
PNR_BUILD := small
PNR_ORDER := pcp_trigger pcp_timebase pcp_crystal_table pcp_ecg_frontend pcp_listmode_fmt \
             pcp_config pcp_rwave_filter pcp_ecg_clockfit pcp_dma_writer pcp_ingress \
             pcp_beat_classifier pcp_merge pcp_rwave_detector pcp_gate_tagger pcp_coinc
PNR_UNITS ?= $(filter $(SYNTH_UNITS),$(PNR_ORDER)) $(filter-out $(PNR_ORDER),$(SYNTH_UNITS))
PNR_JOBS ?= 1
LAYOUT_CORES ?= $(if $(filter 1 2,$(NPROC)),$(NPROC),3)
PNR_OUT := $(BUILD)/pnr

.PHONY: pnr
pnr:
	@test -n "$(strip $(PNR_UNITS))" || { echo "pnr: no units to lay out" >&2; exit 1; }
	@mkdir -p $(PNR_OUT)
	@$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || true
	@status=0; \
	syn/layout/report.py --period $(CLOCK_PERIOD) $(PNR_OUT) $(PNR_UNITS) | tee $(PNR_OUT)/layout.rst || status=1; \
	missing="$(strip $(filter-out $(PNR_UNITS),$(SYNTH_UNITS)))"; \
	if [[ -n "$$missing" ]]; then echo "pnr: not laid out in this run: $$missing" >&2; status=1; fi; \
	$(MAKE) netlist-smoke || status=1; \
	$(MAKE) netlist-reset || status=1; \
	if (( status )); then echo "pnr: FAILED" >&2; fi; \
	exit $$status

pnr-%:
	@echo "layout $* ($(PNR_BUILD): $(PARAMS_$(PNR_BUILD)))"
	@rm -f $(PNR_OUT)/$*/status
	@$(call LAYOUT_RUN,$(PNR_OUT)/$*,$*,syn/layout,$(DESIGN_F),$(PARAMS_$(PNR_BUILD))) || true

# KLayout DRC and LVS of the routed units of make pnr, one after another
SIGNOFF_UNITS ?= $(PNR_UNITS)

.PHONY: signoff
signoff:
	@$(MAKE) -k $(addprefix signoff-,$(SIGNOFF_UNITS)) || true
	@syn/layout/signoff.py $(PNR_OUT) $(SIGNOFF_UNITS) > $(PNR_OUT)/signoff.rst; \
	rc=$$?; cat $(PNR_OUT)/signoff.rst; exit $$rc

signoff-%:
	@echo "signoff $*"
	@$(call SIGNOFF_RUN,$(PNR_OUT)/$*,$*,syn/layout) || true

# format and clean
FORMAT_FILES = $(shell git ls-files '*.sv' 2>/dev/null)
format:
	$(FORMAT) --inplace $(FORMAT_FILES)
format-check:
	$(FORMAT_CHECK) $(FORMAT_FILES)

clean:
	rm -rf build
