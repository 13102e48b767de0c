# GATE-LEVEL SIMULATION
# Poppy runs a netlist with the kit's cell models, from unknown state and with
# specify blocks off. GATE_NETLIST defaults to the netlist of make synth and
# may name the routed one (6_final.v of make pnr).
GATE_DIR ?= $(or $(BUILD),build)/gate
GATE_NETLIST ?= $(SYNTH_DIR)/bkw_bpu.v
GATE_TESTS ?= top_random_1
GATE_TIMEOUT ?= 7200
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(addprefix $(GATE_CELL_DIR)/,\
  asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  empty.v)
GATE_SIM_ARGS = -F $(abspath $(GATE_DIR))/gate.f +define+BKW_GATE_NETLIST -nospecify
GATE_RTL_FILES = $(addprefix rtl/,$(shell cat $(TOP_F)))
GATE_MODULE_NAMES = sed -n 's/^module[[:space:]]\{1,\}\([A-Za-z_][A-Za-z0-9_$$]*\).*/\1/p'

.PHONY: gate-files gate-test gate-reset

# Every module that the netlist defines takes the suffix _gate, in its
# definition and where the netlist places it, so that a hierarchical netlist
# can run beside the RTL units of the same names. Cells and macros are not
# defined in the netlist and keep their names. The clock gate is taken out of
# the kit's sequential models, because rtl/macros holds the model that the RTL
# and the testbench lists already read.
gate-files:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set, so the cell models cannot be found"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate: FAILED, $(GATE_NETLIST) is missing, run make synth first"; exit 1; }
	@for file in $(GATE_CELL_MODELS); do \
	  test -f $$file || { echo "gate: FAILED, $$file is missing"; exit 1; }; \
	done
	@rm -rf $(GATE_DIR)/cells $(GATE_DIR)/gate.f $(GATE_DIR)/bkw_bpu_gate.v $(GATE_DIR)/*_modules.txt
	@mkdir -p $(GATE_DIR)/cells
	@for file in $(GATE_CELL_MODELS); do \
	  awk '/^module ICGx1_ASAP7_75t_R[ (]/ { skip = 1 } !skip { print } skip && /^endmodule/ { skip = 0 }' \
	    $$file > $(GATE_DIR)/cells/$$(basename $$file); \
	done
	@if grep -q 'module ICGx1_ASAP7_75t_R' $(GATE_DIR)/cells/*.v; then echo "gate: FAILED, the clock gate model was not taken out"; exit 1; fi

	@$(GATE_MODULE_NAMES) $(GATE_NETLIST) > $(GATE_DIR)/netlist_modules.txt
	@awk 'FNR == NR { defined[$$1] = 1; next } \
	  match($$0, /^[ \t]*(module[ \t]+)?[A-Za-z_][A-Za-z0-9_$$]*/) { \
	    name = substr($$0, RSTART, RLENGTH); sub(/^[ \t]*(module[ \t]+)?/, "", name); \
	    after = substr($$0, RSTART + RLENGTH, 1); \
	    if ((name in defined) && after ~ /^([ \t(#]|)$$/) \
	      $$0 = substr($$0, 1, RSTART + RLENGTH - 1) "_gate" substr($$0, RSTART + RLENGTH) } \
	  { print }' $(GATE_DIR)/netlist_modules.txt $(GATE_NETLIST) > $(GATE_DIR)/bkw_bpu_gate.v

	@$(GATE_MODULE_NAMES) $(GATE_RTL_FILES) | sort -u > $(GATE_DIR)/rtl_modules.txt
	@test -s $(GATE_DIR)/rtl_modules.txt || { echo "gate: FAILED, no RTL module names found in $(TOP_F)"; exit 1; }
	@clash=$$($(GATE_MODULE_NAMES) $(GATE_DIR)/bkw_bpu_gate.v | sort -u | comm -12 - $(GATE_DIR)/rtl_modules.txt); \
	  test -z "$$clash" || { echo "gate: FAILED, the renamed netlist still defines RTL modules:" $$clash; exit 1; }
	@if grep -E -m 5 "^[[:space:]]*($$(paste -s -d '|' $(GATE_DIR)/rtl_modules.txt))([[:space:](#]|$$)" \
	     $(GATE_DIR)/bkw_bpu_gate.v; then echo "gate: FAILED, the renamed netlist still places RTL modules"; exit 1; fi
	@test $$(grep -c '^module bkw_bpu_gate[[:space:]]*(' $(GATE_DIR)/bkw_bpu_gate.v) -eq 1 \
	  || { echo "gate: FAILED, no module bkw_bpu in $(GATE_NETLIST), so there is no bkw_bpu_gate"; exit 1; }

	@{ for file in $(GATE_CELL_MODELS); do echo "-v cells/$$(basename $$file)"; done; \
	   echo bkw_bpu_gate.v; echo $(CURDIR)/dv/tb/bkw_tb_gate.sv; } > $(GATE_DIR)/gate.f
	@echo "gate: $(GATE_NETLIST) in $(GATE_DIR), modules renamed: $$(wc -l < $(GATE_DIR)/netlist_modules.txt)"

# One test of dv/tests/top.list, with the netlist driving the testbench and
# compared with the RTL at every cycle.
gate-test: gate-files
	$(PYTHON) dv/run_tests.py --list dv/tests/top.list --build $(GATE_DIR)/test --root $(BUILD) --jobs $(JOBS) \
	  --timeout $(GATE_TIMEOUT) --only $(GATE_TESTS) --command '$(call sim_run,{filelist},{top},{seed},$(GATE_SIM_ARGS) {args})'

# Power-up of the netlist alone from unknown state
gate-reset: gate-files
	@mkdir -p $(GATE_DIR)/reset
	cd $(GATE_DIR)/reset && $(call sim_run,$(CURDIR)/dv/tb/tb_bpu_reset.f,tb_bpu_reset,1,$(GATE_SIM_ARGS))
