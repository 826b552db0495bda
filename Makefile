# Warbler-L2 build and check targets

SHELL        := /bin/bash
TOP          := wbl_top
# units that are built but not yet instantiated under the top are linted on their own
LINT_TOPS    := $(TOP) wbl_atomic_alu
RTL_F        := rtl/wbl.f
BUILD        := build
JOBS         ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all check ci lint test elab model mutants formal coverage synth pnr gates gates-unit gates-top clean

# one unit at a time through the OpenROAD flow (outside CI)
DESIGN       ?= wbl_slice_ingress

all: lint elab test

# every top is linted as the behavioural build and as the build that maps every large RAM to
# ASAP7 macros, by both tools, all at once
LINT_VARIANTS := behavioural asap7
LINT_LOGS    := $(foreach tool,verilator slang,$(foreach top,$(LINT_TOPS),\
                  $(foreach variant,$(LINT_VARIANTS),$(BUILD)/lint/$(tool).$(top).$(variant).log)))
lint_defines  = $(if $(filter asap7,$(word 3,$(subst ., ,$(notdir $@)))),+define+WBL_ASAP7_MACROS -f rtl/lib/asap7.f)
lint_top      = $(word 2,$(subst ., ,$(notdir $@)))

lint:
	@rm -rf $(BUILD)/lint
	@mkdir -p $(BUILD)/lint
	@start=$$(date +%s); $(MAKE) --no-print-directory -j$(JOBS) $(LINT_LOGS) || exit 1; \
	  echo "lint: $$(( $$(date +%s) - start )) s"
	@! grep -E '^%(Warning|Error)' $(BUILD)/lint/verilator.*.log || { echo "lint: verilator reported warnings"; exit 1; }
	@! grep -E 'warning:' $(BUILD)/lint/slang.*.log || { echo "lint: slang reported warnings"; exit 1; }
	@echo "lint: clean"

$(BUILD)/lint/verilator.%.log:
	@echo "lint verilator $(lint_top) $(lint_defines)"
	@verilator --lint-only -Wall -Wno-fatal --top-module $(lint_top) -f $(RTL_F) $(lint_defines) > $@ 2>&1 || { cat $@; exit 1; }

$(BUILD)/lint/slang.%.log:
	@echo "lint slang $(lint_top) $(lint_defines)"
	@slang --top $(lint_top) -f $(RTL_F) $(lint_defines) --error-limit=0 > $@ 2>&1 || { cat $@; exit 1; }

# wbl_top is read with its sixteen L1s and eight slices as black boxes, and each of those two
# modules is checked once on its own, in parallel, in place of once per instance
ELAB_TOPS    := wbl_top wbl_l1 wbl_slice
ELAB_BOXES   := wbl_l1 wbl_slice
elab_boxes    = $(if $(filter wbl_top,$*),$(addprefix --blackboxed-module ,$(ELAB_BOXES)))

elab:
	@rm -rf $(BUILD)/elab
	@mkdir -p $(BUILD)/elab
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -j$(JOBS) $(ELAB_TOPS:%=$(BUILD)/elab/%.log) || exit 1; \
	  echo "elab: $$(( $$(date +%s) - start )) s"
	@echo "elab: clean"

$(BUILD)/elab/%.log:
	@echo "elab $* $(elab_boxes)"
	@yosys -q -l $@ -p "read_slang -f $(RTL_F) --top $* --best-effort-hierarchy $(elab_boxes); \
	  script syn/elab.ys" > /dev/null 2>&1 || { tail -30 $@; exit 1; }

test:
	python3 scripts/run_tests.py --jobs $(JOBS)

# every testbench built with coverage on, its tests, then the merged report
coverage:
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage

# lint, elaboration, the proofs and the tests on one pool of slots, with coverage
LINT_SLOTS   ?= 2
CHECK_STEPS  := --step "lint:$(LINT_SLOTS)=$(MAKE) --no-print-directory lint JOBS=$(LINT_SLOTS)" \
                --step "elab:1=$(MAKE) --no-print-directory elab" \
                --step "formal:2=$(MAKE) --no-print-directory formal"

check:
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage $(CHECK_STEPS)

# the check and the mutant rows on the same pool, as CI runs them; each row starts once its
# unit is built and keeps that build's objects
ci:
	python3 scripts/run_tests.py --jobs $(JOBS) --mutants --coverage $(CHECK_STEPS)

MODELS := scope_protocol slice_pipeline

model: $(addprefix $(BUILD)/model/,$(MODELS))
	@for m in $(MODELS); do echo "model $$m"; $(BUILD)/model/$$m || exit 1; done

$(BUILD)/model/%: model/%.m
	mkdir -p $(BUILD)/model
	rumur --threads 2 --deadlock-detection stuck --output $@.c $<
	cc -O2 -mcx16 -o $@ $@.c -lpthread

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

# every proof of dv/formal, each in its own folder; the proofs of rows 30 and 33 read the mutated copies
FORMAL_DIR   := $(abspath $(BUILD))/formal
FORMAL_JOBS  ?= 2

formal:
	@rm -rf $(FORMAL_DIR)
	@python3 dv/formal/mutant_copy.py --id 30 --out $(FORMAL_DIR)/wbl_l2_wake_mutant.v
	@python3 dv/formal/mutant_copy.py --id 33 --out $(FORMAL_DIR)/wbl_l2_wake_mutant33.v
	@start=$$(date +%s); python3 dv/formal/run.py --out $(FORMAL_DIR) --jobs $(FORMAL_JOBS) || exit 1; \
	  echo "formal: $$(( $$(date +%s) - start )) s"

# without DESIGN, the whole design: each block of wbl_top once, then the top over their abstracts
synth:
	$(if $(filter file,$(origin DESIGN)),$(MAKE) -C syn whole,$(MAKE) -C syn synth DESIGN=$(DESIGN))

pnr:
	$(MAKE) -C syn pnr DESIGN=$(DESIGN)

# reset of a unit's netlist from unknown state in Icarus, with the platform's cell models
FLOW_HOME    ?= /opt/orfs/flow
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RESULTS  = $(BUILD)/syn/results/asap7/$(DESIGN)/base
NETLIST      ?= $(GATE_RESULTS)/1_2_yosys.v
GATE_DIR      = $(BUILD)/gates/$(DESIGN)

gates:
	@mkdir -p $(GATE_DIR)
	python3 dv/gates/reset_tb.py --netlist $(NETLIST) --design $(DESIGN) --out $(GATE_DIR)/tb_gates.v
	@# the cell models use edge paths with ifnone, which Icarus reports and skips
	iverilog -o $(GATE_DIR)/sim $(GATE_DIR)/tb_gates.v $(NETLIST) $(GATE_CELLS) \
	  -f rtl/lib/asap7.f 2> $(GATE_DIR)/iverilog.log || { cat $(GATE_DIR)/iverilog.log; exit 1; }
	vvp -n $(GATE_DIR)/sim | tee $(GATE_DIR)/sim.log
	@grep -q '^gates: pass' $(GATE_DIR)/sim.log

# the unit's own testbench with the netlist in place of its RTL, in Verilator
gates-unit:
	python3 dv/gates/unit_test.py --design $(DESIGN) --netlist $(NETLIST) \
	  --out $(GATE_DIR)/unit --cells $(GATE_CELLS) --jobs 2

# the unit's top-level tests with its netlist inside the RTL top
gates-top:
	python3 dv/gates/unit_test.py --design $(DESIGN) --netlist $(NETLIST) --top \
	  --out $(GATE_DIR)/top --cells $(GATE_CELLS) --jobs 2

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
