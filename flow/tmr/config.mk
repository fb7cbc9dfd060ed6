# OpenROAD flow settings for cedar_tmr_store on ASAP7: pass this file's absolute path as
# DESIGN_CONFIG.
CEDAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export CEDAR_ROOT
export PLATFORM = asap7
export DESIGN_NAME ?= cedar_tmr_store
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The block's synthesis file list, paths relative to the repository root. The block has no
# RAM macro: the three copies of the store are flip-flops by design.
export VERILOG_FILES ?= $(addprefix $(CEDAR_ROOT)/,$(shell cat $(CEDAR_ROOT)/rtl/tmr/synth.f))
export SDC_FILE = $(CEDAR_ROOT)/constraints/cedar_tmr_store.sdc
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE =
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
