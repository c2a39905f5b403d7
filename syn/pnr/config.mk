# Skive-IPsec unit layout configuration for the ASAP7 reference flow

SK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
SK_UNIT ?= sk_evt
SK_BUILD ?= egress
SK_TOP = $(SK_UNIT)
SK_FLIST = $(SK_RTL)/$(SK_BUILD).f
include $(SK_ROOT)/syn/config.mk

export SDC_FILE = $(SK_ROOT)/syn/pnr/constraints.sdc
export SK_PNR_DIR = $(SK_ROOT)/syn/pnr

# Name the ports of the build and the outputs that other units also read
SK_BUILD_TOP = $(SK_ROOT)/rtl/top/sk_$(SK_BUILD)_top.v
export SK_BLOCK_INPUTS := $(shell awk '/^ *input/ {gsub(",", "", $$NF); print $$NF}' $(SK_BUILD_TOP))
export SK_BLOCK_OUTPUTS := $(shell awk '/^ *output/ {gsub(",", "", $$NF); print $$NF}' $(SK_BUILD_TOP))
export SK_SHARED_OUTPUTS := $(foreach name,$(SK_BLOCK_OUTPUTS),$(if $(filter-out 0 1,$(shell grep -c '($(name))' $(SK_BUILD_TOP))),$(name)))

# Set the unit's direction for the ingress build
export VERILOG_TOP_PARAMS = $(SK_PARAMS)

# Synthesize the unit flat, because it is placed and timed flat
export SYNTH_HIERARCHICAL = 0

# Fill the core to a density that routes on ASAP7 beside macros
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Repair timing once the ports are tied to the clock tree
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SK_ROOT)/syn/pnr/post_cts.tcl

# Close timing at both corners
export HOLD_SLACK_MARGIN = 0
export SETUP_SLACK_MARGIN = 0

# Keep the units laid out before this one as macros, with their abstracts
SK_BLOCKS ?=
SK_MACRO_LIBS = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
SK_BLOCK_HOME ?=
sk_block_base = $(SK_BLOCK_HOME)/$(1)/results/asap7/$(1)/base
export ADDITIONAL_LEFS += $(foreach block,$(SK_BLOCKS),$(call sk_block_base,$(block))/$(block).lef)
export ADDITIONAL_LIBS += $(foreach block,$(SK_BLOCKS),$(call sk_block_base,$(block))/$(block)_WC.lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(SK_MACRO_LIBS) \
	$(foreach block,$(SK_BLOCKS),$(call sk_block_base,$(block))/$(block)_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(SK_MACRO_LIBS) \
	$(foreach block,$(SK_BLOCKS),$(call sk_block_base,$(block))/$(block)_BC.lib)
