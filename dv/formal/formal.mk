SBY ?= sby
BUILD ?= build
FORMAL_SRC := dv/formal
FORMAL_BUILD := $(BUILD)/formal

# Jobs named file_task
FORMAL_JOBS := ftq_prove ftq_cover update_prove update_drain update_cover update_bmc \
               ras_prove ras_cover pm_prove pm_cover l2btb_prove l2btb_bound l2btb_cover

# The return-stack index widths come from the package, so the return-stack jobs read a copy of
# it with 16 speculative and 8 committed entries. A copy that does not differ in exactly those
# two lines is removed, and the jobs then end in ERROR.
FORMAL_GEN := $(FORMAL_BUILD)/gen
export BKW_FORMAL_GEN := $(abspath $(FORMAL_GEN))

$(FORMAL_GEN)/bkw_pkg.sv: rtl/bkw_pkg.sv
	@mkdir -p $(@D)
	@sed -e 's/^\( *ras_entries: \)32,$$/\18,/' -e 's/^\( *ras_spec_entries: \)64,$$/\116,/' $< > $@
	@test "$$(diff $< $@ | grep -c '^>')" -eq 2 || \
	  { echo "error: return-stack sizes not found in $<"; rm -f $@; }

$(FORMAL_BUILD)/ras_prove.result $(FORMAL_BUILD)/ras_cover.result: $(FORMAL_GEN)/bkw_pkg.sv

FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_JOBS)))

.PHONY: formal formal-force

# A job counts as passed only when its status file reads PASS, so a failed,
# unknown, timed-out or crashed run fails the target.
formal: $(FORMAL_RESULTS)
	@passed=0; failed=0; \
	for result in $(FORMAL_RESULTS); do \
	  cat $$result; \
	  if grep -q ' PASS$$' $$result; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Each job writes its result line and never stops the others.
$(FORMAL_BUILD)/%.result: formal-force
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$* $@
	@job=$*; \
	start=$$(date +%s); \
	(cd $(FORMAL_SRC) && $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$$job $${job%_*}.sby $${job##*_}) \
	  > $(FORMAL_BUILD)/$$job.log 2>&1; \
	status=$$(head -n 1 $(FORMAL_BUILD)/$$job/status 2>/dev/null | cut -d ' ' -f 1); \
	echo "$$job $$(($$(date +%s) - start))s $${status:-ERROR}" > $@

formal-force:
