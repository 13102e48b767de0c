# Bakewell-BPU build: lint, test, elab
include tools/tools.mk

BUILD ?= build
UNITS := $(filter-out common,$(notdir $(wildcard dv/unit/*)))
JOBS ?= 2
TEST_LISTS ?= dv/tests.list dv/tests/top.list

TOP := bkw_bpu
TOP_F := rtl/bkw_bpu.f
MACROS_F := rtl/macros/bkw_macros.f
MACRO_MODELS := $(addprefix rtl/macros/,$(shell cat $(MACROS_F)))

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

# Verilator waivers, each with its reason, are kept in rtl/lint/verilator.vlt
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt
SLANG_LINT := $(SLANG) -q -Werror

.PHONY: all test suite-metrics unit cov lint elab clean versions top-filelist

all: lint test elab

top-filelist:
	@test -f $(TOP_F) || { echo "error: $(TOP_F) is missing, so the design cannot be linted or elaborated"; exit 1; }

lint: top-filelist
	$(VERILATOR_LINT) -F $(TOP_F) -F $(MACROS_F) --top-module $(TOP)
	$(SLANG_LINT) -F $(TOP_F) -F $(MACROS_F) --top $(TOP)

elab: top-filelist
	@$(call elab_run,$(TOP_F),$(TOP),ICGx1_ASAP7_75t_R,$(MACRO_MODELS),$(BUILD)/infra/elab/elab.log)

test: traces
	$(PYTHON) dv/run_tests.py $(addprefix --list ,$(TEST_LISTS)) --build $(BUILD)/test --root $(BUILD) --jobs $(JOBS) \
	  --command '$(SIM_TEMPLATE)' --random-command '$(SIM_RANDOM_TEMPLATE)'
	$(PYTHON) dv/scripts/suite_metrics.py $(BUILD)/test $(addprefix --list ,$(TEST_LISTS))

# Suite figures of the trace tests that the last 'make test' ran
suite-metrics:
	$(PYTHON) dv/scripts/suite_metrics.py $(BUILD)/test $(addprefix --list ,$(TEST_LISTS))

unit: $(addprefix unit-,$(UNITS))

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	cd $(BUILD)/unit/$* && $(call sim_run,$(CURDIR)/dv/unit/$*/tb.f,tb_$*,1,)

# Line and branch coverage of a unit testbench
VERILATOR_COV := $(VERILATOR) --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style

cov: $(addprefix cov-,$(UNITS))

cov-%:
	@mkdir -p $(BUILD)/cov/$*
	$(VERILATOR_COV) -F $(CURDIR)/dv/unit/$*/tb.f --top-module tb_$* -Mdir $(BUILD)/cov/$*/obj -j $(JOBS)
	cd $(BUILD)/cov/$* && ./obj/Vtb_$* +verilator+seed+1 </dev/null
	verilator_coverage --annotate $(BUILD)/cov/$*/annotated $(BUILD)/cov/$*/coverage.dat

versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD)

include dv/tests/traces.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

# Synthesis targets, kept last so that 'all' stays the default goal. The
# equivalence functions come first, as the synthesis and layout targets use them.
include tools/equiv.mk
-include tools/synth.mk
-include tools/pnr.mk
-include tools/gate.mk
