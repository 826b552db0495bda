# unit synthesis, timing and layout through the OpenROAD flow scripts (asap7)
#   make -C syn synth DESIGN=wbl_xbar_req
#   make -C syn pnr   DESIGN=wbl_xbar_req
#   make -C syn whole

SYN_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO      := $(abspath $(SYN_DIR)/..)
DESIGN    ?= wbl_xbar_req
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= 3
BUILD_DIR ?= $(REPO)/build/syn
export TMPDIR = /tmp

ORFS = $(MAKE) --no-print-directory -C $(BUILD_DIR) -f $(FLOW_HOME)/Makefile \
       DESIGN_CONFIG=$(SYN_DIR)/config.mk DESIGN=$(DESIGN) WBL_ROOT=$(REPO) \
       FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(BUILD_DIR) NUM_CORES=$(NUM_CORES)

REPORTS = $(BUILD_DIR)/reports/asap7/$(DESIGN)/base
RESULTS = $(BUILD_DIR)/results/asap7/$(DESIGN)/base
LOGS    = $(BUILD_DIR)/logs/asap7/$(DESIGN)/base

.PHONY: synth synth-arrays synth-timing synth-abstract whole pnr clean-design

# one synthesis at a time, because wbl_slice alone needs about 10 GB
.NOTPARALLEL:

# the blocks of the top, as listed in config.mk
WBL_BLOCKS := $(shell sed -n 's/^export WBL_BLOCKS = //p' $(SYN_DIR)/config.mk)

# the OpenROAD netlist reader takes no parameters on the black-box blocks of wbl_top
synth:
	@mkdir -p $(BUILD_DIR)
	$(MAKE) -f $(SYN_DIR)/Makefile synth-arrays
	$(if $(filter wbl_top,$(DESIGN)),$(ORFS) $(RESULTS)/1_2_yosys.v && \
	  python3 $(SYN_DIR)/strip_params.py $(RESULTS)/1_2_yosys.v)
	$(ORFS) synth
	$(MAKE) -f $(SYN_DIR)/Makefile synth-timing

# register arrays over 4096 bits, which the flow maps to flops
synth-arrays:
	@mkdir -p $(REPORTS)
	$(ORFS) run-yosys RUN_YOSYS_ARGS="-q -c $(SYN_DIR)/arrays.tcl"
	@cat $(REPORTS)/wbl_arrays.txt

# post-synthesis timing at WC without wires, written to wbl_timing.rpt
synth-timing:
	$(ORFS) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl RUN_LOG_NAME_STEM=1_3_wbl_timing
	@cat $(REPORTS)/wbl_timing_summary.txt

# timing model and abstract LEF of a block, read by the top's run
synth-abstract:
	$(ORFS) run RUN_SCRIPT=$(SYN_DIR)/abstract.tcl RUN_LOG_NAME_STEM=1_4_wbl_abstract

# every block of the top once, then the top over their abstracts, then the table
whole:
	@for block in $(WBL_BLOCKS); do \
	  $(MAKE) -f $(SYN_DIR)/Makefile synth synth-abstract DESIGN=$$block || exit 1; \
	done
	$(MAKE) -f $(SYN_DIR)/Makefile synth DESIGN=wbl_top
	$(ORFS) DESIGN=wbl_top run RUN_SCRIPT=$(SYN_DIR)/whole.tcl RUN_LOG_NAME_STEM=1_5_wbl_whole
	@cat $(BUILD_DIR)/reports/asap7/wbl_top/base/wbl_whole.txt

# through detailed route, extraction and the final report, for runs outside CI
pnr:
	@mkdir -p $(BUILD_DIR)
	$(ORFS) finish

clean-design:
	rm -rf $(BUILD_DIR)/*/asap7/$(DESIGN)
