# LAYOUT
# The stock OpenROAD-flow-scripts flow runs on laypnr, from the netlist and
# macro list of make synth. Layout settings stay in syn/config.mk and its hooks.
PNR_DIR ?= $(or $(BUILD),build)/pnr
PNR_CORES ?= 4
PNR_EXE ?= /usr/local/bin/laypnr
PNR_CONFIG ?= syn/config.mk

# The virtual clock of the ports is set to follow our tree from the floorplan
# on. The flow variable PNR_ALIGN_VIRTUAL_CLOCKS=1 left clk_io ideal after the
# tree in the stock flow, so a hook of our own sets it. The hooks of global
# placement keep the netlist's inverters during that stage alone, and the hook
# of clock tree synthesis, which replaces the design's own, keeps its repair
# from rebuilding logic.
PNR_FLOW_SETTINGS = POST_FLOORPLAN_TCL=$(abspath tools/pnr_floorplan.tcl) \
  PRE_GLOBAL_PLACE_TCL=$(abspath tools/pnr_global_place.tcl) \
  POST_GLOBAL_PLACE_TCL=$(abspath tools/pnr_global_place_end.tcl) \
  PRE_CTS_TCL=$(abspath tools/pnr_cts.tcl)

PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_DIR)) \
  BKW_SYNTH_DIR=$(abspath $(SYNTH_DIR)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  $(PNR_FLOW_SETTINGS)

.PHONY: pnr pnr-layout pnr-check

# The whole run is timed, synthesis included, for the check's summary.
pnr:
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/pnr.seconds
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory synth && $(MAKE) --no-print-directory pnr-layout || exit 1; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/pnr.seconds
	@$(MAKE) --no-print-directory pnr-check

# Every stage is redone from the netlist of make synth. The wall time of the
# flow is kept beside its folders for the check.
pnr-layout: synth-check-platform
	@test -f $(SYNTH_DIR)/bkw_bpu.v -a -f $(SYNTH_DIR)/macros.txt \
	  || { echo "pnr: FAILED, no netlist in $(SYNTH_DIR), run make synth first"; exit 1; }
	@rm -rf $(PNR_DIR)/logs $(PNR_DIR)/objects $(PNR_DIR)/reports $(PNR_DIR)/results $(PNR_DIR)/flow.* $(PNR_DIR)/pnr.seconds
	@mkdir -p $(PNR_DIR)
	@start=$$(date +%s); status=0; \
	$(PNR_FLOW) > $(PNR_DIR)/flow.log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/flow.seconds; \
	tail -n 20 $(PNR_DIR)/flow.log; \
	echo "pnr: log in $(PNR_DIR)/flow.log, $$(cat $(PNR_DIR)/flow.seconds) s"; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED, the flow stopped with status $$status"; exit 1; fi

# The check reads the corner report of syn/final_corners.tcl and the
# router's DRC report, compares the macro count with the netlist's, and fails
# on any stage that gave a kept unit a new port (LPN-0191).
PNR_REPORTS = $(PNR_DIR)/reports/asap7/bkw_bpu/base

pnr-check:
	@test -f $(SYNTH_DIR)/bkw_bpu.v || { echo "pnr-check: FAILED, no netlist in $(SYNTH_DIR)"; exit 1; }
	@$(or $(PYTHON),python3) tools/pnr_check.py --corners $(PNR_REPORTS)/6_corners.rpt \
	  --drc $(PNR_REPORTS)/5_route_drc.rpt --corner-names WC BC \
	  --macros $$(grep -cE '^[[:space:]]*fake[a-z0-9_]+[[:space:]]' $(SYNTH_DIR)/bkw_bpu.v) \
	  --logs $(PNR_DIR)/logs/asap7/bkw_bpu/base --layout-seconds $(PNR_DIR)/flow.seconds \
	  $(if $(wildcard $(PNR_DIR)/pnr.seconds),--total-seconds $(PNR_DIR)/pnr.seconds)

# EQUIVALENCE
# The routed netlist is proved unit by unit as make synth-equiv proves the
# synthesized one, with macros compared at their pins. The layout keeps the
# modules and ports of the units. Fillers and taps are already left out of
# 6_final.v.
PNR_RESULTS = $(PNR_DIR)/results/asap7/bkw_bpu/base
PNR_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_EQUIV_DIR = $(PNR_DIR)/equiv
PNR_EQUIV_WALL ?= 3600
PNR_EQUIV_HINTS ?=
PNR_EQUIV_RESULTS = $(foreach module,$(EQUIV_PROOFS),$(PNR_EQUIV_DIR)/$(module)/result.txt)

.PHONY: pnr-equiv

$(eval $(call equiv_targets,pnr-equiv,PNR))
