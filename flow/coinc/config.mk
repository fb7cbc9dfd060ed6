# OpenROAD flow settings for cedar_coinc on ASAP7: pass this file's absolute path as DESIGN_CONFIG.
CEDAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export CEDAR_ROOT
export PLATFORM = asap7
export DESIGN_NAME ?= cedar_coinc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The block's synthesis file list, paths relative to the repository root. The record FIFO
# (16 x 104 bits by default, at most 32 x 104) is flops inside the RAM wrapper: no macro.
export VERILOG_FILES ?= $(addprefix $(CEDAR_ROOT)/,$(shell cat $(CEDAR_ROOT)/rtl/coinc/synth.f))
export SDC_FILE = $(CEDAR_ROOT)/constraints/cedar_coinc.sdc
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDITIONAL_LEFS =
export ADDITIONAL_LIBS =
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE =
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
