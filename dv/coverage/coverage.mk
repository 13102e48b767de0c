BUILD ?= build
JOBS ?= 2
PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR := $(BUILD)/coverage
COV_SRC := $(COV_DIR)/src
COV_STAMP := $(COV_DIR)/commit
COV_REV ?= HEAD
COV_LIST ?= dv/tests/top.list
COV_UNITS ?= bimodal btb ftq hist pm sc sram tage ubtb update wrappers
COV_HERE := $(dir $(lastword $(MAKEFILE_LIST)))
COV_EMPTY := \# SystemC::Coverage-3

COV_BUILD := $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style -j $(JOBS)

# Test names come from the measured commit's list once it is exported
COV_LIST_FILE := $(firstword $(wildcard $(COV_SRC)/$(COV_LIST)) $(COV_LIST))
COV_TESTS := $(shell awk '$$1 !~ /^\#/ && $$3 == "tb_bpu" {print $$1}' $(COV_LIST_FILE) 2>/dev/null)
COV_KNOWN := $(shell awk '$$1 !~ /^\#/ && $$3 == "tb_bpu" && $$NF == "known" {print $$1}' $(COV_LIST_FILE) 2>/dev/null)
COV_TOP_RUNS := $(addprefix $(COV_DIR)/runs/,$(addsuffix .dat,$(COV_TESTS)))
COV_UNIT_RUNS := $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)/coverage.dat)

.PHONY: coverage coverage-clean coverage-force
# An empty .SECONDARY would make every target secondary, and a missing run would then be skipped
ifneq ($(strip $(COV_UNITS)),)
.SECONDARY: $(foreach unit,$(COV_UNITS),$(COV_DIR)/unit/$(unit)/obj/Vtb)
endif

coverage: $(COV_DIR)/summary.txt

# SNAPSHOT
# The RTL is measured from a clean export of one commit, so edits in the working
# tree never mix into the figures. The stamp changes only with the commit, which
# keeps the long build from being repeated.
coverage-force:

$(COV_STAMP): coverage-force
	@mkdir -p $(COV_DIR)
	@rev=$$(git rev-parse $(COV_REV)); \
	if [ ! -f $@ ] || [ "$$(cat $@)" != "$$rev" ]; then \
	  rm -rf $(COV_SRC) && mkdir -p $(COV_SRC) && \
	  git archive $$rev | tar -x -C $(COV_SRC) && echo $$rev > $@; \
	fi; \
	echo "coverage: measuring commit $$rev"

# TOP-LEVEL BUILD
# Verilator leaves an unchanged binary untouched, so the binary is touched to
# keep it newer than the stamp and the runs from being rebuilt again.
$(COV_DIR)/obj/Vtb_bpu: $(COV_STAMP)
	$(COV_BUILD) -F $(COV_SRC)/dv/tb/tb_bpu.f --top-module tb_bpu -Mdir $(COV_DIR)/obj \
	  > $(COV_DIR)/build.log 2>&1 || { tail -40 $(COV_DIR)/build.log; exit 1; }
	@touch $@

# TOP-LEVEL RUNS
# A failing run is recorded and judged by the summary instead of stopping make,
# so one bad seed does not hide the coverage of the others. A line with
# random_start starts every variable from a random value.
$(COV_TOP_RUNS): $(COV_DIR)/runs/%.dat: $(COV_DIR)/obj/Vtb_bpu | traces
	@mkdir -p $(dir $@)
	@rm -f $@ $(@:.dat=.rc)
	@line=$$(awk '$$1 == "$*"' $(COV_SRC)/$(COV_LIST)); \
	if [ -z "$$line" ]; then \
	  echo "$* is not in the list of commit $$(cat $(COV_STAMP))" > $(@:.dat=.log); \
	  echo 1 > $(@:.dat=.rc); echo '$(COV_EMPTY)' > $@; exit 0; \
	fi; \
	set -- $$line; seed=$$4; shift 4; args=""; \
	for word in "$$@"; do \
	  case $$word in \
	    random_start=*) args="$$args +verilator+rand+reset+2" ;; \
	    known) ;; \
	    *) args="$$args $$(echo "$$word" | sed 's#{build}#$(abspath $(BUILD))#')" ;; \
	  esac; \
	done; \
	echo "coverage: $* seed $$seed$$args"; \
	status=0; \
	$(COV_DIR)/obj/Vtb_bpu +verilator+seed+$$seed +verilator+error+limit+100000 \
	  +verilator+coverage+file+$@ $$args > $(@:.dat=.log) 2>&1 </dev/null || status=$$?; \
	echo $$status > $(@:.dat=.rc); \
	echo "coverage: $* exit $$status, $$(grep -E '^[0-9]+ passed' $(@:.dat=.log) | tail -1)"; \
	[ -s $@ ] || echo '$(COV_EMPTY)' > $@

# UNIT BUILDS AND RUNS
$(COV_DIR)/unit/%/obj/Vtb: $(COV_STAMP)
	@mkdir -p $(COV_DIR)/unit/$*
	$(COV_BUILD) -F $(COV_SRC)/dv/unit/$*/tb.f --top-module tb_$* -Mdir $(COV_DIR)/unit/$*/obj \
	  -o Vtb > $(COV_DIR)/unit/$*/build.log 2>&1 || { tail -40 $(COV_DIR)/unit/$*/build.log; exit 1; }
	@touch $@

$(COV_DIR)/unit/%/coverage.dat: $(COV_DIR)/unit/%/obj/Vtb
	@rm -f $@
	@status=0; (cd $(COV_DIR)/unit/$* && ./obj/Vtb +verilator+seed+1 \
	  +verilator+coverage+file+coverage.dat > run.log 2>&1 </dev/null) || status=$$?; \
	echo $$status > $(COV_DIR)/unit/$*/run.rc; \
	echo "coverage: unit $* exit $$status, $$(grep -E '^[0-9]+ passed' $(COV_DIR)/unit/$*/run.log | tail -1)"; \
	[ -s $@ ] || echo '$(COV_EMPTY)' > $@

# MERGE AND SUMMARY
# The top-level figure is printed for reference. The figure over every run
# decides the target.
COV_REPORT = $(PYTHON) $(COV_HERE)cov_summary.py --rtl $(COV_SRC)/rtl \
  --exclusions $(COV_HERE)exclusions.txt $(addprefix --known ,$(COV_KNOWN))

$(COV_DIR)/summary.txt: $(COV_TOP_RUNS) $(COV_UNIT_RUNS) $(COV_HERE)exclusions.txt \
  $(COV_HERE)cover_points.txt $(COV_HERE)cov_summary.py
	$(VERILATOR_COVERAGE) -write $(COV_DIR)/top.dat $(COV_TOP_RUNS)
	$(VERILATOR_COVERAGE) -write $(COV_DIR)/merged.dat $(COV_TOP_RUNS) $(COV_UNIT_RUNS)
	@rm -rf $(COV_DIR)/annotated
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat
	@{ echo "commit $$(cat $(COV_STAMP))"; \
	   echo "top-level runs: $(COV_TESTS)"; \
	   echo "unit runs: $(COV_UNITS)"; \
	   echo; echo "TOP-LEVEL RUNS ONLY"; \
	   $(COV_REPORT) --reference $(COV_DIR)/top.dat; \
	   echo; echo "TOP-LEVEL AND UNIT RUNS"; \
	} > $@.part 2>&1
	@status=0; $(COV_REPORT) $(COV_DIR)/merged.dat --cover-points $(COV_HERE)cover_points.txt \
	  --uncovered $(COV_DIR)/uncovered.txt $(addprefix --log ,$(COV_TOP_RUNS:.dat=.log)) \
	  $(addprefix --unit-log ,$(COV_UNIT_RUNS:coverage.dat=run.log)) >> $@.part 2>&1 || status=$$?; \
	cat $@.part; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED, details in $@.part"; exit 1; fi; \
	mv $@.part $@

coverage-clean:
	rm -rf $(COV_DIR)
