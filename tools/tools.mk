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

# elab_check: file list, top module, clock-gate module kept as a black box
elab_check = $(SYN) lint --top $(2) --rules chip --no-latches --blackbox $(3) -F $(1)
