# Warbler-L2 build and check targets

SHELL        := /bin/bash
TOP          := wbl_top
RTL_F        := rtl/wbl.f
BUILD        := build
JOBS         ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all lint test elab model mutants figures clean

all: lint elab test

lint:
	verilator --lint-only -Wall -Wno-fatal --top-module $(TOP) -f $(RTL_F) dv/lint_waivers.vlt 2>&1 | tee $(BUILD)/lint_verilator.log; \
	  test $${PIPESTATUS[0]} -eq 0
	@! grep -E '^%(Warning|Error)' $(BUILD)/lint_verilator.log || { echo "lint: verilator reported warnings"; exit 1; }
	slang --top $(TOP) -f $(RTL_F) --error-limit=0 2>&1 | tee $(BUILD)/lint_slang.log; \
	  test $${PIPESTATUS[0]} -eq 0
	@! grep -E 'warning:' $(BUILD)/lint_slang.log || { echo "lint: slang reported warnings"; exit 1; }
	@echo "lint: clean"

elab:
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys
	@echo "elab: clean"

test:
	python3 scripts/run_tests.py --jobs $(JOBS)

MODELS := scope_protocol slice_pipeline

model: $(addprefix $(BUILD)/model/,$(MODELS))
	@for m in $(MODELS); do echo "model $$m"; $(BUILD)/model/$$m || exit 1; done

$(BUILD)/model/%: model/%.m
	mkdir -p $(BUILD)/model
	rumur --threads 4 --deadlock-detection stuck --output $@.c $<
	cc -O2 -mcx16 -o $@ $@.c -lpthread

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
