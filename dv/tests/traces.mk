# Branch traces of the test programs, built from source on every machine

TRACE_CASES := $(basename $(notdir $(wildcard dv/tests/cases/*.c)))
TRACE_DIR := $(BUILD)/traces
RISCV_CC ?= riscv64-unknown-elf-gcc
RISCV_OBJDUMP ?= riscv64-unknown-elf-objdump
RISCV_ISS ?= qemu-riscv64
RISCV_CFLAGS := -O2 -march=rv64gc -mabi=lp64d -ffreestanding -nostdlib -static -Wl,--no-relax-gp

# Region a of large_spread is placed 64 KiB into the 32 MiB region a + 1, so every region
# has a BTB tag of its own
RISCV_LDFLAGS_large_spread := \
  -Wl,--section-start=.region0=0x2010000 \
  -Wl,--section-start=.region1=0x4010000 \
  -Wl,--section-start=.region2=0x6010000 \
  -Wl,--section-start=.region3=0x8010000 \
  -Wl,--section-start=.region4=0xa010000 \
  -Wl,--section-start=.region5=0xc010000

.PHONY: traces

traces: $(addprefix $(TRACE_DIR)/,$(addsuffix .trace,$(TRACE_CASES)))

$(TRACE_DIR)/%.trace: dv/tests/cases/%.c $(wildcard dv/tests/cases/*.h) dv/scripts/make_trace.py
	@mkdir -p $(TRACE_DIR)
	$(RISCV_CC) $(RISCV_CFLAGS) $(RISCV_LDFLAGS_$*) -o $(TRACE_DIR)/$*.elf $<
	$(RISCV_ISS) -one-insn-per-tb -d exec,nochain -D $(TRACE_DIR)/$*.log $(TRACE_DIR)/$*.elf
	python3 dv/scripts/make_trace.py $(TRACE_DIR)/$*.elf $(TRACE_DIR)/$*.log $(RISCV_OBJDUMP) $(TRACE_DIR)/$*

# Every trace program to its end. The accuracy target is judged on these runs, which take
# several minutes each and stay outside CI.
.PHONY: test-full

test-full: traces
	$(PYTHON) dv/run_tests.py --list dv/tests/full.list --build $(BUILD)/test-full --root $(BUILD) \
	  --jobs $(JOBS) --timeout 1800 --command '$(SIM_TEMPLATE)' --random-command '$(SIM_RANDOM_TEMPLATE)'
	$(PYTHON) dv/scripts/suite_metrics.py $(BUILD)/test-full --list dv/tests/full.list
