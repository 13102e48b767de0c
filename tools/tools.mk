# Commands of the team's simulator, synthesis, equivalence and layout tools.
# The rest of the build refers to these variables and functions only.

SIM ?= poppy
SYN ?= gatesyn
EQV ?= eqcheck
PNR ?= laypnr

# sim_run: file list, top module, seed, extra arguments
sim_run = $(SIM) sim -F $(1) --top $(2) --seed $(3) $(4)

# sim_run_random: as sim_run, registers of module $(5) start from random values
sim_run_random = $(SIM) sim -F $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(5) $(4)

# SIM_TEMPLATE: sim_run with placeholders that the test runner fills in
SIM_TEMPLATE = $(call sim_run,{filelist},{top},{seed},{args})
SIM_RANDOM_TEMPLATE = $(call sim_run_random,{filelist},{top},{seed},{args},{module})

# elab_check: file list, top module, clock-gate cell, trusted model files
# (macros and library cells, read but not judged), run record, list prefix.
# Declaring the cell with --gate makes its output a clock. --no-latches would
# then refuse the cell's enable latch, so latches are checked on the list.
elab_check = $(SYN) --run-record $(5) lint --top $(2) --rules chip --gate $(3) --lists $(6) \
  $(addprefix --ours ,$(4)) -F $(1)

# elab_run: elab_check arguments up to the models, then the log file. A run
# passes only when the tool exits 0, prints its banner, reports no ERROR line
# and elab_summary.py finds the warning totals of the run record, equal to
# those of the log, and no latch but those of the clock gates. Old results are
# removed first, because a run that stops early leaves them in place.
define elab_run
mkdir -p $(dir $(5))
rm -f $(basename $(5)).run.json $(basename $(5))_*.txt
status=0; $(call elab_check,$(1),$(2),$(3),$(4),$(basename $(5)).run.json,$(basename $(5))_) > $(5) 2>&1 || status=$$?; \
cat $(5); \
if [ $$status -ne 0 ]; then echo "elab: FAILED, exit status $$status"; exit 1; fi; \
if ! grep -q '^generated-by: $(SYN) ' $(5); then echo "elab: FAILED, no report from $(SYN)"; exit 1; fi; \
if grep -q '^ERROR' $(5); then echo "elab: FAILED, errors reported"; exit 1; fi; \
$(or $(PYTHON),python3) tools/elab_summary.py --log $(5) --record $(basename $(5)).run.json \
  --lists $(basename $(5))_ --status $$status
endef

# TOOL_VERSIONS: one line per tool, as the tools report themselves
TOOL_VERSIONS = $(SIM) --version; $(SYN) --version; $(EQV) --version; $(PNR) -version

