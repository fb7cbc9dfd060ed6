# synth-timing: layout-flow synthesis of cedar_daq and a slow-corner setup check of its netlist,
# into build/timing/. Needs FLOW_HOME (OpenROAD flow scripts) and OpenSTA's sta on PATH.
TIMING_DIR := $(CURDIR)/build/timing
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/flow/config.mk WORK_HOME=$(TIMING_DIR) NUM_CORES=$(or $(NPROC),2)
# Units reported one by one (instance paths of the default configuration).
TIMING_UNITS ?= u_strobe_gen u_capture gen_dp[0].u_dp gen_dp[1].u_dp gen_dp[2].u_dp \
	gen_dp[3].u_dp u_merge u_staging u_writer u_arbiter u_cmd_ctrl u_spi

.PHONY: synth-timing
synth-timing:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "error: FLOW_HOME does not name the flow" >&2; exit 1; }
	@command -v sta >/dev/null || { echo "error: sta not found on PATH" >&2; exit 1; }
	TMPDIR=/tmp $(ORFS) synth
	TIMING_LIBS="$$($(ORFS) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	TIMING_NETLIST=$(TIMING_DIR)/results/asap7/cedar_daq/base/1_2_yosys.v TIMING_TOP=cedar_daq \
	SDC_FILE=$(CURDIR)/constraints/cedar_daq.sdc TIMING_UNITS='$(TIMING_UNITS)' \
	sta -no_init -no_splash -exit flow/synth_timing.tcl >$(TIMING_DIR)/synth_timing.rpt 2>&1 || \
	{ tail -3 $(TIMING_DIR)/synth_timing.rpt >&2; exit 1; }
	@grep -E '^cells|^unit|^worst setup slack' $(TIMING_DIR)/synth_timing.rpt
