# EQUIVALENCE
# A netlist that keeps the units of SYNTH_UNITS as modules is proved one
# module at a time. Each unit is proved against its own RTL, and the top is
# proved with the units as black boxes in the reference and in the netlist.
EQUIV_CLOCKS ?= clk_i
EQUIV_THREADS ?= 1
EQUIV_PROOFS = $(SYNTH_UNITS) $(SYNTH_TOP)

# The reference cannot box a unit that takes a type parameter (SV-037), so
# the top proof keeps these units whole on both sides.
EQUIV_TOP_WHOLE ?= bkw_pred_pipe bkw_pm
EQUIV_TOP_BOXES = $(filter-out $(EQUIV_TOP_WHOLE),$(SYNTH_UNITS))

# The reset synchronizer's flops have no partner in the reference, which the
# rule on clock and reset pulses refuses, so that rule is off where the
# synchronizer lies. Glitches on clock and reset are then not checked there.
EQUIV_CONTROL_RULE_OFF ?= $(SYNTH_TOP)

# Cell and macro libraries, the macros as listed by synthesis
EQUIV_LIBS = $(SYNTH_CELL_LIBS) $$(sed 's|.*|$(SYNTH_LIB_DIR)/&.lib|' $(abspath $(SYNTH_DIR))/macros.txt)

# equiv_wrap: netlist, unit, name of the reference in in/. Wraps both sides
# without the unit's unread output bits and names the wrapper as top.
define equiv_wrap
if ! $(or $(PYTHON),python3) $(CURDIR)/tools/equiv_live.py unit $(abspath $(1)) $(2) $(SYNTH_TOP) \
    --reference in/$(3).v --reference-wrapper in/live_$(3).v --netlist-wrapper in/live_net.v \
    --dropped dropped.txt > live.log 2>&1; then cat live.log; status=no-wrapper; \
else \
  cat live.log; \
  if [ -f in/live_net.v ]; then top=$(2)_live; fi; \
  if [ -s dropped.txt ]; then echo "equiv: $(2) is proved without its $$(wc -l < dropped.txt) output bits that nothing outside the unit reads (dropped.txt)"; fi; \
fi
endef

# equiv_list: words, as a list of the job file
equiv_list = [$$(for item in $(1); do printf "'%s', " $$item; done | sed 's/, $$//')]

# equiv_record: module, folder. Writes result.txt from status and start.
define equiv_record
seconds=$$(( $$(date +%s) - start )); \
memory=$$(grep -oE '"peak_rss_mb": *[0-9]+' equiv.log.report.json 2>/dev/null | grep -oE '[0-9]+$$'); \
echo "$(1) $$(cat cells.txt 2>/dev/null || echo -) $$status $$seconds $${memory:--}" > result.txt; \
echo "equiv: $(1) ended with status $$status after $$seconds s, in $(2)"
endef

# equiv_prove: netlist, module, folder, hints folder (may be empty), wall
# budget in seconds. The checker refuses inputs in its own folder and paths
# through links, so the inputs are copied one folder below, and the part step
# of equiv_live.py also fails on a missing module or on an instance of another
# module that is neither proved nor boxed. The recipe passes
# once result.txt is written, so that every proof of a make -j run ends, and
# the summary judges them.
#
# A unit is proved through a wrapper (equiv_live.py) when some of its output
# bits are read by nothing outside it, or when the layout gave it ports that
# its RTL lacks. The wrapper leaves those bits out, which the top proof makes
# safe because it sees the units as boxes. In the netlist's wrapper a new
# input is tied to the original input that the same top-level net reaches
# through buffers and inverter pairs, and a new output is left open. The
# reference gets a wrapper of its own with the RTL's ports only. The top
# proof refuses a boxed unit with new ports, since its box would not match.
#
# Layout disconnects unit inputs that the unit does not read, or rebuilds the
# buffers and inverters in front of them, so such a pin can sit on a net
# without a source or carry the complement of its synthesized signal. The
# checker compares every input of a box, so each input bit that the routed
# unit does not read is tied in the top (ties.txt) to the unit output, top
# input or constant that drives it in the synthesized netlist through buffers
# and inverters. The tie is inverted where that path holds an odd number of
# inverters. An undriven net takes the tie itself, and a pin on a driven net
# is moved to a net of its own, so the net's other readers keep their source.
# The design keeps its function, because nothing reads the pin, and the
# unit's own proof keeps that input free. A driven pin behind any other cell
# stays on its net and is compared. Any other cell behind an undriven pin, an
# undriven bit that anything reads, and a bit that only the synthesized unit
# reads fail the proof as layout faults.
define equiv_prove
rm -rf $(3); mkdir -p $(3)/in; \
cd $(3) || exit 1; \
start=$$(date +%s); status=; \
modules="$(2) $(if $(filter $(SYNTH_TOP),$(2)),$(EQUIV_TOP_WHOLE))"; \
boxes="$(if $(filter $(SYNTH_TOP),$(2)),$(EQUIV_TOP_BOXES))"; \
libs="$(EQUIV_LIBS)"; \
if [ ! -f $(abspath $(1)) ]; then echo "equiv: $(1) is missing"; status=no-netlist; fi; \
if [ -z "$$status" ] && [ ! -f $(abspath $(SYNTH_DIR))/macros.txt ]; then echo "equiv: no macro list in $(SYNTH_DIR)"; status=no-macros; fi; \
if [ -z "$$status" ] && ! $(or $(PYTHON),python3) $(CURDIR)/tools/equiv_live.py part $(abspath $(1)) $$modules \
    --boxes $$boxes --out in/net.v --cells cells.txt > part.log 2>&1; then cat part.log; status=no-module; fi; \
if [ -z "$$status" ] && ! $(SYN) ref --top $(2) $$(for lib in $$libs; do echo --lib $$lib; done) \
    $$(for box in $$boxes; do echo --blackbox $$box; done) -o in/ref.v --findings ref.findings \
    -F $(CURDIR)/$(SYNTH_FILELIST) > ref.log 2>&1; then cat ref.log; status=no-reference; fi; \
top=$(2); \
if [ -z "$$status" ] && [ "$(2)" != "$(SYNTH_TOP)" ]; then $(call equiv_wrap,$(1),$(2),ref); fi; \
if [ -z "$$status" ] && [ -n "$$boxes" ] && ! $(or $(PYTHON),python3) $(CURDIR)/tools/equiv_live.py boxes \
    $(abspath $(1)) $$boxes --reference in/ref.v.boxes > boxes.log 2>&1; then cat boxes.log; status=new-ports; fi; \
if [ -z "$$status" ] && [ "$(2)" = "$(SYNTH_TOP)" ]; then \
  if ! $(or $(PYTHON),python3) $(CURDIR)/tools/equiv_live.py repair-top $(abspath $(1)) $(2) $$boxes \
      --part in/net.v --synthesized $(abspath $(SYNTH_DIR))/$(SYNTH_TOP).v --ties ties.txt > ties.log 2>&1; \
  then cat ties.log; status=unread-pins; \
  else echo "equiv: $(2) ties unread box inputs to their synthesized sources (ties.txt)," \
    "$$(grep -c ' (undriven net ' ties.txt) on undriven nets and $$(grep -c ' (driven net ' ties.txt) detached" \
    "from driven nets, and keeps $$(grep -c 'kept compared' ties.log) behind other logic compared (ties.log)"; fi; \
fi; \
if [ -z "$$status" ]; then \
  golden_x=free; \
  if grep -qE '^(x|undriven|full_case|parallel_case)[[:space:]]' ref.findings; then golden_x=dont_care; fi; \
  $(if $(4),cp -r $(abspath $(4)) in/stages;) \
  { echo "input_paths:"; \
    if [ "$$top" = "$(2)" ]; then \
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
      echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
    else \
      echo "  - ['in/ref.v', 'in/live_ref.v', 'in/ref.v.boxes']"; \
      echo "  - ['in/net.v', 'in/live_net.v', 'in/ref.v.boxes']"; \
    fi; \
    echo "verilog_design1_top: $$top"; \
    echo "verilog_design2_top: $$top"; \
    echo "liberty_files: $(call equiv_list,$$libs)"; \
    echo "mode: replace"; \
    echo "golden_x: $$golden_x"; \
    echo "coarse_cells: true"; \
    echo "clock: $(call equiv_list,$(EQUIV_CLOCKS))"; \
    $(if $(filter $(2),$(EQUIV_CONTROL_RULE_OFF)),echo "control_rule: off";) \
    echo "threads: $(EQUIV_THREADS)"; \
    $(if $(4),echo "hints: ['in/stages']";) \
    echo "budget_wall_s: $(5)"; \
    echo "log_file: equiv.log"; } > job.yaml; \
  status=0; $(EQV) --config job.yaml > equiv.out 2>&1 || status=$$?; \
fi; \
$(call equiv_record,$(2),$(3))
endef

# equiv_summary: folder, modules, summary file. Lists each proof and fails
# unless every one exited 0. A proof without a result counts as failed.
define equiv_summary
test -n "$(strip $(2))" || { echo "equiv: FAILED, no module to prove"; exit 1; }; \
{ printf '%-16s %9s %13s %9s %9s\n' module cells status seconds MB; \
  for module in $(2); do \
    if [ -f $(1)/$$module/result.txt ]; then \
      printf '%-16s %9s %13s %9s %9s\n' $$(cat $(1)/$$module/result.txt); \
    else printf '%-16s %9s %13s %9s %9s\n' $$module - no-result - -; fi; \
  done; } > $(3); \
cat $(3); \
failed=$$(awk 'NR > 1 && $$3 != "0" { print $$1 }' $(3)); \
if [ -n "$$failed" ]; then echo "equiv: FAILED," $$failed; exit 1; fi; \
echo "equiv: passed, $(words $(2)) of $(words $(2)) proofs"
endef

.PHONY: equiv-always
equiv-always:

# equiv_targets: step name, variable prefix. The step proves every module of
# $(prefix)_NETLIST into $(prefix)_EQUIV_DIR and judges them in one summary,
# and step-NAME proves one module.
define equiv_targets
$(1): $$($(2)_EQUIV_RESULTS)
	@$$(call equiv_summary,$$($(2)_EQUIV_DIR),$$(EQUIV_PROOFS),$$($(2)_EQUIV_DIR)/summary.txt)

$(1)-%: $$($(2)_EQUIV_DIR)/%/result.txt
	@$$(call equiv_summary,$$($(2)_EQUIV_DIR),$$*,$$($(2)_EQUIV_DIR)/$$*/summary.txt)

.PRECIOUS: $$($(2)_EQUIV_DIR)/%/result.txt

$$($(2)_EQUIV_DIR)/%/result.txt: equiv-always synth-check-platform
	@$$(call equiv_prove,$$($(2)_NETLIST),$$*,$$($(2)_EQUIV_DIR)/$$*,$$($(2)_EQUIV_HINTS),$$($(2)_EQUIV_WALL))
endef

# LAYOUT STEP ALONE
# pnr-synth-equiv-UNIT proves the routed unit against the synthesized one of
# the same build, netlist against netlist. The layout renames no register, so
# the registers are paired one to one and the claim is strict. Both sides are
# wrapped as in the unit proofs, without the output bits that nothing in the
# routed top reads, because the layout leaves some of them without a source.
# The top is not proved this way, and a name outside SYNTH_UNITS fails.
PNR_SYNTH_EQUIV_DIR = $(PNR_DIR)/equiv-synth
PNR_SYNTH_EQUIV_WALL ?= 1800

# equiv_layout: routed netlist, synthesized netlist, unit, folder, wall
# budget in seconds. result.txt is written as by equiv_prove.
define equiv_layout
rm -rf $(4); mkdir -p $(4)/in; \
cd $(4) || exit 1; \
start=$$(date +%s); status=; \
libs="$(EQUIV_LIBS)"; \
if [ -z "$(filter $(3),$(SYNTH_UNITS))" ]; then echo "equiv: $(3) is not a unit of SYNTH_UNITS"; status=not-a-unit; fi; \
for netlist in $(abspath $(1)) $(abspath $(2)); do \
  if [ -z "$$status" ] && [ ! -f $$netlist ]; then echo "equiv: $$netlist is missing"; status=no-netlist; fi; \
done; \
if [ -z "$$status" ] && [ ! -f $(abspath $(SYNTH_DIR))/macros.txt ]; then echo "equiv: no macro list in $(SYNTH_DIR)"; status=no-macros; fi; \
if [ -z "$$status" ] && ! $(or $(PYTHON),python3) $(CURDIR)/tools/equiv_live.py part $(abspath $(2)) $(3) \
    --out in/synth.v --cells synth_cells.txt > part.log 2>&1; then cat part.log; status=no-module; fi; \
if [ -z "$$status" ] && ! $(or $(PYTHON),python3) $(CURDIR)/tools/equiv_live.py part $(abspath $(1)) $(3) \
    --out in/net.v --cells cells.txt >> part.log 2>&1; then cat part.log; status=no-module; fi; \
top=$(3); \
if [ -z "$$status" ]; then $(call equiv_wrap,$(1),$(3),synth); fi; \
if [ -z "$$status" ]; then \
  { echo "input_paths:"; \
    if [ "$$top" = "$(3)" ]; then \
      echo "  - ['in/synth.v']"; \
      echo "  - ['in/net.v']"; \
    else \
      echo "  - ['in/synth.v', 'in/live_synth.v']"; \
      echo "  - ['in/net.v', 'in/live_net.v']"; \
    fi; \
    echo "verilog_design1_top: $$top"; \
    echo "verilog_design2_top: $$top"; \
    echo "liberty_files: $(call equiv_list,$$libs)"; \
    echo "registers: paired"; \
    echo "clock: $(call equiv_list,$(EQUIV_CLOCKS))"; \
    echo "threads: $(EQUIV_THREADS)"; \
    echo "budget_wall_s: $(5)"; \
    echo "log_file: equiv.log"; } > job.yaml; \
  status=0; $(EQV) --config job.yaml > equiv.out 2>&1 || status=$$?; \
fi; \
$(call equiv_record,$(3),$(4))
endef

pnr-synth-equiv-%: equiv-always synth-check-platform
	@$(call equiv_layout,$(PNR_NETLIST),$(SYNTH_NETLIST),$*,$(PNR_SYNTH_EQUIV_DIR)/$*,$(PNR_SYNTH_EQUIV_WALL))
	@$(call equiv_summary,$(PNR_SYNTH_EQUIV_DIR),$*,$(PNR_SYNTH_EQUIV_DIR)/$*/summary.txt)
