# Skive-IPsec synthesis configuration for the ASAP7 reference flow

SK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SK_RTL ?= $(SK_ROOT)/rtl
SK_TOP ?= sk_egress_top
SK_FLIST ?= $(SK_RTL)/egress.f

export PLATFORM = asap7
export DESIGN_NAME = $(SK_TOP)
export DESIGN_NICKNAME = $(SK_TOP)

# Sources with the macro branch of the RAM wrappers
SK_MACRO_FILES = \
	$(SK_RTL)/common/sk_ram_macro_sp.v \
	$(SK_RTL)/common/sk_ram_macro_sp_cell.v \
	$(SK_RTL)/common/sk_ram_macro_1r1w.v \
	$(SK_RTL)/common/sk_ram_macro_1r1w_cell.v

export VERILOG_FILES = $(patsubst rtl/%,$(SK_RTL)/%,$(filter-out +%,$(shell cat $(SK_FLIST)))) $(SK_MACRO_FILES)
export VERILOG_INCLUDE_DIRS = $(SK_RTL)/include
export VERILOG_DEFINES = -D SK_SYNTH_MACROS
export SDC_FILE = $(SK_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang

# Extract FSMs in the first synthesis pass only. The hierarchical flow runs
# the coarse passes twice, and Yosys 0.69 crashes when a state register that
# the first pass recoded is extracted again (seen on the ingress build).
export SYNTH_ARGS = -noabc -nofsm
export SYNTH_HIERARCHICAL = 1

# Keep only modules above about 2,000 NAND2 equivalents as hierarchy. Each kept
# module is a separate ABC run of 10 to 20 seconds, and the egress build has
# about 190 modules when every FIFO and decoder is kept.
export SYNTH_MINIMUM_KEEP_SIZE = 2000
export ADDER_MAP_FILE :=

# Yosys counts the flop FIFOs as memories, and the largest (dispatch job FIFO,
# 4 words of 3,194 bits) is above the flow's 4,096-bit limit. The limit is
# raised for them only, because every RAM wrapper above 4,096 bits is mapped
# onto macros.
export SYNTH_MEMORY_MAX_BITS = 16384

# Slow corner for timing, fast corner kept for layout
export CORNER = WC
export CORNERS = WC BC

# Macros reachable from the RAM wrappers
SK_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
	fakeram7_128x64 fakeram7_64x256 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout settings
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
