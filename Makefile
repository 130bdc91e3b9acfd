# ============================================================================
# Makefile : lint, tests, structural lint and models of Spica-EP
# ============================================================================

RTL_DIR   ?= rtl
BUILD_DIR ?= build
VERILATOR ?= verilator
SLANG     ?= slang
PYTHON    ?= python3

# ----------------------------------------------------------------------------
# Job counts
# ----------------------------------------------------------------------------
# nproc counts only the cores that this process may use. The tests and the
# mutants each take half of them, and a simulator build compiles two files at
# a time unless the machine has fewer than four cores.
CORES     := $(shell nproc 2>/dev/null || echo 2)
SIM_JOBS  ?= $(if $(filter 1 2 3,$(CORES)),1,2)
ifndef TEST_JOBS
TEST_JOBS := $(shell echo $$(( ($(CORES) + 1) / 2 )))
endif
export TEST_JOBS

# Verilator's runtime library is compiled once for each set of flags and
# shared by every simulator build, the mutants' builds among them
export SPK_RUNTIME_CACHE ?= $(abspath build/runtime)
export OBJCACHE          ?= $(PYTHON) $(abspath scripts/runtime_cache.py)

include tools/tools.mk

TOP        := spk_top
BUILDS     := large small
FILELIST_large := $(RTL_DIR)/spk_top_large.f
FILELIST_small := $(RTL_DIR)/spk_top_small.f

-include tools/synth.mk
-include tools/pnr.mk

-include dv/coverage/coverage.mk

UNIT_TESTS  :=
TOP_TESTS   :=
TEST_BUILDS :=
TEST_USES   :=
include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
-include model/model.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk

.PHONY: all ci lint elab test model mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# The tests run on the coverage builds, so each simulator is built once. The
# mutants and then the proofs run beside them, and the two sides share the
# cores through TEST_JOBS. Make is not given -j for them, because its job
# server would then ration the test runs that the scripts start. The top-level
# simulator builds and the longest tests that follow them set the wall time,
# so the mutants and proofs run at a lower priority and take the cores that
# those leave.
ci:
	@$(MAKE) --no-print-directory -j$(CORES) --output-sync=target lint elab
	@nice -n 10 $(MAKE) --no-print-directory ci-mutants-formal & side=$$!; \
	$(MAKE) --no-print-directory ci-test-coverage; tests=$$?; \
	wait $$side; mutants=$$?; \
	echo "ci: tests and coverage exit $$tests, mutants and proofs exit $$mutants"; \
	test $$tests -eq 0 && test $$mutants -eq 0

.PHONY: ci-mutants-formal ci-test-coverage
ci-mutants-formal:
	$(MAKE) --no-print-directory mutants
	$(MAKE) --no-print-directory -j$(FORMAL_JOBS) formal

ci-test-coverage:
	$(MAKE) --no-print-directory COVERAGE=1 test
	$(MAKE) --no-print-directory COVERAGE_ENFORCE=1 coverage-report

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Waivers sit next to the code they cover, each with its reason. The file
# lists hold only RTL, which both tools read as Verilog-2005. slang's mode
# sets only the keywords and still accepts size casts, '0 fills and
# assignment operators, which Verilator refuses. Neither refuses a loop
# variable declared in a for header.
LINT_LANGUAGE := 1364-2005

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall --default-language $(LINT_LANGUAGE) --top-module $(TOP) -f $(FILELIST_$*)
	$(SLANG) --std $(LINT_LANGUAGE) --top $(TOP) -f $(FILELIST_$*) -q --error-limit 50

# ----------------------------------------------------------------------------
# Structural lint by the synthesis tool
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@rm -f $(BUILD_DIR)/elab/$*.log
	$(call elab_cmd,$(TOP),$(FILELIST_$*),$(BUILD_DIR)/elab/$*.log) || (cat $(BUILD_DIR)/elab/$*.log; exit 1)
	@echo "elab $*: no latch, loop, undriven or multiply driven net"
	@$(call elab_check,$(BUILD_DIR)/elab/$*.log)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	$(PYTHON) scripts/run_tests.py $(addprefix --build ,$(TEST_BUILDS)) $(addprefix --uses ,$(TEST_USES)) \
	    $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD_DIR)
