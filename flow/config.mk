# OpenROAD flow settings for cedar_daq on ASAP7: pass this file's absolute path as DESIGN_CONFIG.
CEDAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export CEDAR_ROOT
export PLATFORM = asap7
export DESIGN_NAME ?= cedar_daq
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The synthesis file list, paths relative to the repository root; the macro comes from its
# Liberty view, so neither its black box nor its simulation model is read.
export VERILOG_FILES ?= $(addprefix $(CEDAR_ROOT)/,$(shell cat $(CEDAR_ROOT)/rtl/synth.f))
export SDC_FILE = $(CEDAR_ROOT)/constraints/cedar_daq.sdc
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE =
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
# The platform's list of cells the flow may not use, less the hold buffers HB1xp67 .. HB4xp67
# (override: the platform sets its list after this file). Every input may change at the clock
# edge, so each input path needs about the clock tree's insertion delay at the fast corner;
# chains of BUFx2 give it at about a third of a hold buffer's delay per cell, and a layout with
# the platform's list took 17,499 of them and its global route overflowed beside the pins.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
	N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*
