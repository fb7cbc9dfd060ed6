# OpenROAD flow settings for cedar_wave on ASAP7: pass this file's absolute path as DESIGN_CONFIG.
CEDAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export CEDAR_ROOT
export PLATFORM = asap7
export DESIGN_NAME ?= cedar_wave
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The block's synthesis file list, paths relative to the repository root; the macros come from
# their Liberty views, so neither black boxes nor simulation models are read.
export VERILOG_FILES ?= $(addprefix $(CEDAR_ROOT)/,$(shell cat $(CEDAR_ROOT)/rtl/wave/synth.f))
export SDC_FILE = $(CEDAR_ROOT)/constraints/cedar_wave.sdc
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The two history rings are fakeram7_256x256 macros; the word FIFO (256 x 33 bits by default)
# is two fakeregfile_128x64 macros.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE =
# The two 33 x 84 um ring macros dominate the area; the logic around them is small.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55
