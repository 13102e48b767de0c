# PLATFORM
SYNTH_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(SYNTH_PLATFORM_DIR)/lib/NLDM

# Slow corner, RVT. The first library sets the time unit (ps), so the macro
# libraries, which count in ns, go last.
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,\
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

SYNTH_CELL_LEFS = $(SYNTH_PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(SYNTH_PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# Same cells as the layout flow bars, except the clock gate that
# bkw_clock_gate instantiates.
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# DESIGN
SYNTH_TOP ?= bkw_bpu
SYNTH_FILELIST ?= rtl/bkw_bpu.f
SYNTH_MODELS_F ?= rtl/macros/bkw_macros.f
SYNTH_SDC ?= syn/bkw_bpu.sdc
SYNTH_DIR ?= $(or $(BUILD),build)/synth
SYNTH_THREADS ?= 4

# The units of the top stay modules with the ports of their text, so that the
# routed netlist can be proved unit by unit. The wrappers inside them are
# flattened into their units. make synth-unit builds a unit alone and keeps
# nothing, because the names are not found below another top.
SYNTH_UNITS ?= bkw_pred_pipe bkw_ubtb bkw_s1_dir bkw_hist bkw_ras bkw_btb bkw_bimodal \
  bkw_tage bkw_sc bkw_imli bkw_ind bkw_ftq bkw_update bkw_pm bkw_l2btb
SYNTH_KEEP ?= $(SYNTH_UNITS)

SYNTH_MODELS = $(basename $(shell cat $(SYNTH_MODELS_F)))

# synth_macros: top, folder. The design is elaborated with every cell model as
# a black box, and the RAM shapes that it instantiates go to macros.txt.
define synth_macros
$(SYN) elab --top $(1) $(addprefix --blackbox ,$(SYNTH_MODELS)) -o $(2)/elab.sv \
  -F $(SYNTH_FILELIST) -F $(SYNTH_MODELS_F) > $(2)/elab.log 2>&1 \
  || { cat $(2)/elab.log; echo "synth: FAILED, the design does not elaborate"; exit 1; }; \
grep -oE '^[[:space:]]*fake[a-z0-9_]+[[:space:]]' $(2)/elab.sv | awk '{print $$1}' | sort -u > $(2)/macros.txt
endef

# synth_run: top, folder, words before the script, extra settings. Warnings
# stay in the log and the rest is shown.
define synth_run
mkdir -p $(2)
$(call synth_macros,$(1),$(2)); \
macros=$$(cat $(2)/macros.txt); macro_libs=; macro_lefs=; \
for macro in $$macros; do \
  test -f $(SYNTH_LIB_DIR)/$$macro.lib -a -f $(SYNTH_PLATFORM_DIR)/lef/$$macro.lef \
    || { echo "synth: FAILED, the platform has no library or abstract for $$macro"; exit 1; }; \
  macro_libs="$$macro_libs $(SYNTH_LIB_DIR)/$$macro.lib"; \
  macro_lefs="$$macro_lefs $(SYNTH_PLATFORM_DIR)/lef/$$macro.lef"; \
done; \
echo "synth: macros" $$macros; \
status=0; $(SYN) $(3) tools/synth.tcl top $(1) out $(2) filelist $(SYNTH_FILELIST) sdc $(SYNTH_SDC) \
  libs "$(SYNTH_CELL_LIBS) $$macro_libs" lefs "$(SYNTH_CELL_LEFS) $$macro_lefs" \
  rc $(SYNTH_PLATFORM_DIR)/setRC.tcl dont_use "$(SYNTH_DONT_USE)" \
  threads $(SYNTH_THREADS) $(if $(and $(SYNTH_KEEP),$(filter $(SYNTH_TOP),$(1))),keep "$(SYNTH_KEEP)") $(4) > $(2)/synth.log 2>&1 || status=$$?; \
grep -v '^Warning' $(2)/synth.log; \
echo "synth: log in $(2)/synth.log, $$(grep -c '^Warning' $(2)/synth.log) warnings"; \
if [ $$status -ne 0 ]; then echo "synth: FAILED, exit status $$status"; exit 1; fi
endef

.PHONY: synth synth-unit synth-equiv synth-check-platform

synth-check-platform:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set, so the ASAP7 libraries cannot be found"; exit 1; }
	@for file in $(SYNTH_CELL_LIBS) $(SYNTH_CELL_LEFS); do \
	  test -f $$file || { echo "synth: $$file is missing"; exit 1; }; \
	done

# The run record turns a run cut short into a failure. A constraint that
# matches nothing is only a warning (SDC-002), so the log is checked for it.
# With SYNTH_STAGES=1 the stages are kept in $(SYNTH_DIR)/stages, to be given
# as hints (SYNTH_EQUIV_HINTS, PNR_EQUIV_HINTS). They give the same netlist and
# cost more time.
SYNTH_STAGES ?= 0

synth: synth-check-platform
	@rm -rf $(SYNTH_DIR)/run.json $(SYNTH_DIR)/stages
	@$(call synth_run,$(SYNTH_TOP),$(SYNTH_DIR),--run-record $(SYNTH_DIR)/run.json,$(if $(filter 1,$(SYNTH_STAGES)),stages $(SYNTH_DIR)/stages))
	@if grep 'SDC-002' $(SYNTH_DIR)/synth.log; then echo "synth: FAILED, constraints that did not apply"; exit 1; fi

# A unit takes the top constraints. Lines on ports that the unit lacks only
# warn, and every other input gets the 1.2 ns budget of the top.
synth-unit: synth-check-platform
	@test -n "$(UNIT)" || { echo "synth-unit: give the module as UNIT=name"; exit 1; }
	@$(call synth_run,$(UNIT),$(SYNTH_DIR)/$(UNIT),)

# EQUIVALENCE
# The netlist of make synth is proved unit by unit (equiv.mk), each proof in
# its own folder, so make -j runs them side by side. No hints are given by
# default: the stages of SYNTH_STAGES=1 describe the flat design, and the
# checker leaves their ladder out of a unit proof as too large.
SYNTH_NETLIST = $(SYNTH_DIR)/$(SYNTH_TOP).v
SYNTH_EQUIV_DIR = $(SYNTH_DIR)/equiv
SYNTH_EQUIV_WALL ?= 3600
SYNTH_EQUIV_HINTS ?=
SYNTH_EQUIV_RESULTS = $(foreach module,$(EQUIV_PROOFS),$(SYNTH_EQUIV_DIR)/$(module)/result.txt)

$(eval $(call equiv_targets,synth-equiv,SYNTH))
