# lc_bridge design configuration for the OpenROAD flow

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)..)

export DESIGN_NAME = lc_bridge
export DESIGN_NICKNAME = lc_bridge
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^[-+]' $(REPO_DIR)/rtl/lc_bridge.f))
export SDC_FILE = $(SYN_DIR)constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# ABC stalls on the flattened design, so every module of more than
# SYNTH_MINIMUM_KEEP_SIZE NAND2 equivalents is kept and mapped on its own
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000

# Timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros the wrappers can pick
RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
	fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram_256x64 \
	fakeram_256x128 fakeram7_256x256 fakeram_512x8 fakeram7_2048x39 \
	fakeram_32x46 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Yosys maps the adders itself
export ADDER_MAP_FILE =
