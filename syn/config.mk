# one configuration for every unit, chosen by DESIGN (or DESIGN_NAME)
DESIGN ?= wbl_xbar_req
export DESIGN_NAME ?= $(DESIGN)
export PLATFORM = asap7

WBL_SYN := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
WBL_ROOT ?= $(abspath $(WBL_SYN)/..)

# rtl file lists per area
WBL_XBAR_UNITS = wbl_xbar_req wbl_xbar_req_input wbl_xbar_req_output \
                 wbl_xbar_rsp wbl_slice_ingress wbl_slice_egress wbl_drr_arb
WBL_L1_UNITS   = wbl_l1 wbl_l1_tags wbl_l1_data wbl_l1_pipe wbl_l1_miss \
                 wbl_l1_tgt wbl_l1_ack wbl_l1_out wbl_l1_queue wbl_l1_rsp wbl_l1_scope \
                 wbl_l1_return
WBL_CTRL_UNITS = wbl_ctrl wbl_fault_unit wbl_tenant_mgr
WBL_MEM_UNITS  = wbl_l2_mem wbl_tag_cache wbl_wbb wbl_axi_mgr
WBL_LIB_UNITS  = wbl_ram_sp wbl_fifo wbl_rr_arb wbl_credit_counter

ifneq ($(filter $(DESIGN_NAME),$(WBL_XBAR_UNITS)),)
  WBL_FLISTS ?= rtl/lib/lib.f rtl/xbar/xbar.f
else ifneq ($(filter $(DESIGN_NAME),$(WBL_L1_UNITS)),)
  WBL_FLISTS ?= rtl/lib/lib.f rtl/l1/l1.f
else ifneq ($(filter $(DESIGN_NAME),$(WBL_CTRL_UNITS)),)
  WBL_FLISTS ?= rtl/lib/lib.f rtl/ctrl/ctrl.f
else ifneq ($(filter $(DESIGN_NAME),$(WBL_MEM_UNITS)),)
  WBL_FLISTS ?= rtl/lib/lib.f rtl/l2mem/l2mem.f
else ifneq ($(filter $(DESIGN_NAME),$(WBL_LIB_UNITS)),)
  WBL_FLISTS ?= rtl/lib/lib.f
else
  WBL_FLISTS ?= rtl/wbl.f
endif

# expand -f recursively, keep sources, collect +incdir+
wbl_words = $(if $(1),$(shell sed -e 's/\/\/.*//' -e 's/^[[:space:]]*-f[[:space:]]*/-f:/' $(WBL_ROOT)/$(1)))
wbl_sources = $(foreach w,$(call wbl_words,$(1)),$(if $(filter -f:%,$(w)),$(call wbl_sources,$(patsubst -f:%,%,$(w))),$(if $(filter +% -%,$(w)),,$(WBL_ROOT)/$(w))))
wbl_incdirs = $(foreach w,$(call wbl_words,$(1)),$(if $(filter -f:%,$(w)),$(call wbl_incdirs,$(patsubst -f:%,%,$(w))),$(patsubst +incdir+%,$(WBL_ROOT)/%,$(filter +incdir+%,$(w)))))

export VERILOG_FILES := $(sort $(foreach f,$(WBL_FLISTS),$(call wbl_sources,$(f))))
export VERILOG_INCLUDE_DIRS := $(sort $(WBL_ROOT)/rtl/include $(foreach f,$(WBL_FLISTS),$(call wbl_incdirs,$(f))))
export VERILOG_DEFINES = -D WBL_ASAP7_MACROS
export SDC_FILE = $(WBL_SYN)/constraints.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# RAMs come only through wbl_ram_sp, so every other unpacked array is registers
export SYNTH_SLANG_ARGS = --no-implicit-memories
export ADDER_MAP_FILE =

# large units are mapped module by module, so that ABC sees one copy of each
WBL_HIER_UNITS = wbl_xbar_req wbl_l1 wbl_slice
ifneq ($(filter $(DESIGN_NAME),$(WBL_HIER_UNITS)),)
  export SYNTH_HIERARCHICAL ?= 1
endif

# memory macros behind wbl_ram_sp and wbl_rf_1r1w, per unit; a unit not listed gets them all
WBL_MACROS_wbl_slice_ingress   = fakeram7_64x256
WBL_MACROS_wbl_l1              = fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 \
                                 fakeregfile_64x64
WBL_MACROS_wbl_l1_tags         = fakeram7_256x32
WBL_MACROS_wbl_l1_data         = fakeram7_256x256
WBL_MACROS_wbl_ctrl            = fakeram7_256x32
WBL_MACROS_wbl_fault_unit      = fakeram7_256x32
WBL_MACROS_wbl_xbar_req        =
WBL_MACROS_wbl_xbar_req_input  =
WBL_MACROS_wbl_xbar_req_output =
WBL_MACROS_wbl_xbar_rsp        =
WBL_MACROS_wbl_l1_pipe         =
WBL_MACROS_wbl_l1_miss         = fakeram7_64x256
WBL_MACROS_wbl_l1_tgt          =
WBL_MACROS_wbl_l1_ack          =
WBL_MACROS_wbl_l1_out          = fakeregfile_64x64
WBL_MACROS_wbl_l1_queue        = fakeregfile_64x64
WBL_MACROS_wbl_l1_rsp          =
WBL_MACROS_wbl_l1_return       = fakeram7_64x256
WBL_MACROS_wbl_l1_scope        =
WBL_MACROS_wbl_tenant_mgr      =
WBL_MACROS_wbl_l2_mshr         = fakeregfile_64x64 fakeregfile_128x64
WBL_MACROS_wbl_l2_tags         = fakeregfile_128x64
WBL_MACROS_wbl_l2_lookup       = fakeregfile_64x64 fakeregfile_128x64
WBL_MACROS_wbl_l2_back         = fakeram7_256x256
WBL_ALL_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
                 fakeregfile_64x64 fakeregfile_128x64
ifeq ($(origin WBL_MACROS_$(DESIGN_NAME)),undefined)
  WBL_MACROS ?= $(WBL_ALL_MACROS)
else
  WBL_MACROS ?= $(WBL_MACROS_$(DESIGN_NAME))
endif

WBL_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(foreach m,$(WBL_MACROS),$(WBL_PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(WBL_MACROS),$(WBL_PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners: setup at WC, hold also at BC
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the top over the abstracts of its blocks
# wbl_top is read with every module it instantiates as a black box. Each block stands in
# through the abstract LEF written by syn/abstract.tcl after its own run, which has no timing
# model, so the top's timing covers its own logic and ports only. The macro libraries stay,
# because the front end still resolves the RAMs inside the black boxes.
export WBL_BLOCKS = wbl_slice wbl_l1 wbl_xbar_req wbl_xbar_rsp wbl_ctrl wbl_probe_router
ifeq ($(DESIGN_NAME),wbl_top)
  WBL_BLOCK_DIR = $(WORK_HOME)/results/asap7
  export SYNTH_BLACKBOXES = $(WBL_BLOCKS)
  export ADDITIONAL_LEFS = $(foreach b,$(WBL_BLOCKS),$(WBL_BLOCK_DIR)/$(b)/base/$(b).lef)
endif

# floorplan and placement
# A unit with many pins and few cells gets a lower utilization, because a core sized by its
# cell area is too short around the edge for its pins. At 40 percent the probe router had 474
# pins on a 25 um core, and the detailed router took half an hour for 40 percent of its
# first pass.
WBL_UTILIZATION_wbl_probe_router = 10
# 11,332 pins need a die perimeter of about 1,090 um, so this 2,000 um2 unit sits in a
# core of about 280 um square
WBL_UTILIZATION_wbl_xbar_req_output = 2.5
# 6,791 pins need a die perimeter of about 652 um
WBL_UTILIZATION_wbl_l1_pipe = 11
export CORE_UTILIZATION ?= $(or $(WBL_UTILIZATION_$(DESIGN_NAME)),40)
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
# wbl_l1_out packs 18 register-file macros, and with 2 um between them its first routing
# pass left 2,510 shorts and spacing faults in the channels, so it gets wider channels and
# the core area to hold them
WBL_HALO_wbl_l1_out = 6 6
WBL_UTILIZATION_wbl_l1_out = 25
export MACRO_PLACE_HALO ?= $(or $(WBL_HALO_$(DESIGN_NAME)),2 2)

# the reset exception is lifted once placement has buffered rst_n
export PRE_CTS_TCL = $(WBL_SYN)/pre_cts.tcl

# per-corner sign-off figures after extraction
export POST_FINAL_REPORT_TCL = $(WBL_SYN)/signoff.tcl
