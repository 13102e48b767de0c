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

# elab_check: file list, top module, clock-gate module kept as a black box,
# trusted model files (macros and library cells, read but not judged)
elab_check = $(SYN) lint --top $(2) --rules chip --no-latches --blackbox $(3) $(addprefix --ours ,$(4)) -F $(1)

# elab_run: elab_check arguments, then the log file. A run passes only when
# the tool exits 0, prints its banner and reports no ERROR line, so a crash
# or a run cut short fails too.
define elab_run
mkdir -p $(dir $(5))
status=0; $(call elab_check,$(1),$(2),$(3),$(4)) > $(5) 2>&1 || status=$$?; \
cat $(5); \
if [ $$status -ne 0 ]; then echo "elab: FAILED, exit status $$status"; exit 1; fi; \
if ! grep -q '^generated-by: $(SYN) ' $(5); then echo "elab: FAILED, no report from $(SYN)"; exit 1; fi; \
if grep -q '^ERROR' $(5); then echo "elab: FAILED, errors reported"; exit 1; fi; \
echo "elab: passed with $$(grep -c '^Warning' $(5)) warnings"
endef

# TOOL_VERSIONS: one line per tool, as the tools report themselves
TOOL_VERSIONS = $(SIM) --version; $(SYN) --version; $(EQV) --version; $(PNR) -version

