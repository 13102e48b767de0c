SBY ?= sby
BUILD ?= build
FORMAL_SRC := dv/formal
FORMAL_BUILD := $(BUILD)/formal

# Jobs named file_task
FORMAL_JOBS := ftq_bmc ftq_cover update_prove update_drain update_cover update_bmc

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
