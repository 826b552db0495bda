# Warbler-L2 build and check targets

SHELL        := /bin/bash
TOP          := wbl_top
# units that are built but not yet instantiated under the top are linted on their own
LINT_TOPS    := $(TOP) wbl_atomic_alu
RTL_F        := rtl/wbl.f
BUILD        := build
JOBS         ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all lint test elab model mutants synth pnr clean

# one unit at a time through the OpenROAD flow (outside CI)
DESIGN       ?= wbl_slice_ingress

all: lint elab test

# the second pass lints the build that maps every large RAM to ASAP7 macros
lint:
	@rm -f $(BUILD)/lint_*.log
	@for top in $(LINT_TOPS); do for defs in "" "+define+WBL_ASAP7_MACROS -f rtl/lib/asap7.f"; do \
	  echo "lint $$top $$defs"; \
	  verilator --lint-only -Wall -Wno-fatal --top-module $$top -f $(RTL_F) $$defs >> $(BUILD)/lint_verilator.log 2>&1 || exit 1; \
	  slang --top $$top -f $(RTL_F) $$defs --error-limit=0 >> $(BUILD)/lint_slang.log 2>&1 || exit 1; \
	done; done
	@! grep -E '^%(Warning|Error)' $(BUILD)/lint_verilator.log || { echo "lint: verilator reported warnings"; exit 1; }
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

synth:
	$(MAKE) -C syn synth DESIGN=$(DESIGN)

pnr:
	$(MAKE) -C syn pnr DESIGN=$(DESIGN)

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
