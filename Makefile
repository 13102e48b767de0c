# Bakewell-BPU build: lint, test, elab
include tools/tools.mk

BUILD ?= build
UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: all test unit lint elab clean

all: lint test elab

unit: $(addprefix unit-,$(UNITS))

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	cd $(BUILD)/unit/$* && $(call sim_run,$(CURDIR)/dv/unit/$*/tb.f,tb_$*,1,)

clean:
	rm -rf $(BUILD)
