export PLATFORM = asap7
export DESIGN_NAME = gw_top
export DESIGN_NICKNAME = grasswren

export VERILOG_FILES = $(shell cat $(SYN_BUILD)/files.txt)
export VERILOG_DEFINES = -DGW_ASAP7_MACROS $(GW_DEFINES)
export SDC_FILE = $(SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# The DMA W queue (32 entries of 148 bits) is the largest memory left to Yosys, and it
# stays in flops. gw_fifo shows its head without a read cycle. The RAM macros have one
# port, and a register file macro would need a prefetch register and a write bypass.
export SYNTH_MEMORY_MAX_BITS = 8192

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40

# Hold is repaired on global-route parasitics, and detailed routing adds a few
# picoseconds of skew on the short paths into the RAM data pins. Repair aims 20 ps
# above zero so that the routed unit keeps positive hold slack at BC.
export HOLD_SLACK_MARGIN = 20
export PLACE_DENSITY = 0.55
export NUM_CORES ?= $(shell nproc)

# reduced layout configuration
GW_REDUCED_DEFINES = -DGW_LANES=4 -DGW_ACT_WORDS=2048 -DGW_WGT_WORDS=256 -DGW_OBUF_WORDS=256
ifeq ($(FLOW_VARIANT),reduced)
export GW_DEFINES = $(GW_REDUCED_DEFINES)
export SYNTH_MEMORY_MAX_BITS = 8192
endif

# one layout unit of the reduced configuration, named by the variant
include $(dir $(lastword $(MAKEFILE_LIST)))units.mk
GW_UNIT := $(filter $(FLOW_VARIANT),$(PNR_UNITS) $(NLU_PNR_UNITS))
ifneq ($(GW_UNIT),)
export DESIGN_NAME = $(GW_UNIT)
export VERILOG_FILES = $(shell cat $(SYN_BUILD)/files_$(GW_UNIT).txt)
export GW_DEFINES = $(GW_REDUCED_DEFINES)
export SYNTH_MEMORY_MAX_BITS = 8192
ifneq ($($(GW_UNIT)_HOLD_MARGIN),)
export HOLD_SLACK_MARGIN = $($(GW_UNIT)_HOLD_MARGIN)
endif
ifneq ($($(GW_UNIT)_DIE),)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 $($(GW_UNIT)_DIE) $($(GW_UNIT)_DIE)
export CORE_AREA = 2 2 $(shell echo $$(($($(GW_UNIT)_DIE) - 2))) $(shell echo $$(($($(GW_UNIT)_DIE) - 2)))
endif
endif

# the nonlinear unit, a block of its own with its register-file macros
ifeq ($(FLOW_VARIANT),nlu)
export DESIGN_NAME = gw_nlu_top
export DESIGN_NICKNAME = grasswren_nlu
export VERILOG_FILES = $(shell cat $(SYN_BUILD)/files_nlu.txt)
export GW_DEFINES =
NLU_MACROS = fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(NLU_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(NLU_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The exponential's constant chunk tables (up to 256 x 41 bits) are read-only, so Yosys
# inferring them as memories only means that they become logic. No writable store of the
# block is left above 8,192 bits.
export SYNTH_MEMORY_MAX_BITS = 16384
endif

# A unit of the nonlinear unit is built at the block's own size, with the macros that
# its stores map to and the top parameters of its instance.
ifneq ($(filter $(GW_UNIT),$(NLU_PNR_UNITS)),)
export GW_DEFINES =
export SYNTH_MEMORY_MAX_BITS = 16384
export ADDITIONAL_LEFS = $(foreach macro,$($(GW_UNIT)_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$($(GW_UNIT)_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export VERILOG_TOP_PARAMS = $($(GW_UNIT)_PARAMS)
endif
