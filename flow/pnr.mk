# pnr: the OpenROAD flow from RTL to a routed, filled layout of cedar_daq on ASAP7 into
# build/pnr/, then flow/pnr_check.tcl on the result. gate-test and gate-x run the flow's
# synthesized netlist: the first through one top-level test in Verilator, the second from
# unknown state in Icarus. Needs FLOW_HOME; PNR_CORES sets the flow's thread count.
PNR_DIR := $(CURDIR)/build/pnr
PNR_ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/flow/config.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(or $(PNR_CORES),$(NPROC))
PNR_RESULTS = $(PNR_DIR)/results/asap7/cedar_daq/base
GATE_NETLIST ?= $(PNR_RESULTS)/1_2_yosys.v
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# The standard-cell models of the library flavour the flow maps to (RVT), and the empty
# models of the physical-only cells.
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v)) $(GATE_CELLS)/empty.v
GATE_TEST ?= full_rate
GATE_SEED ?= 1

.PHONY: pnr pnr-check gate-netlist gate-test gate-x

need-flow = test -f "$(FLOW_HOME)/Makefile" || { echo "error: FLOW_HOME does not name the flow" >&2; exit 1; }

pnr:
	@$(need-flow)
	TMPDIR=/tmp $(PNR_ORFS) finish
	@$(MAKE) --no-print-directory pnr-check

# The flow's `run` target gives the check the flow's variables; its exit status does not
# survive the flow's log pipe, so the verdict is read from the check's own last line.
pnr-check:
	@$(need-flow)
	@rm -f $(PNR_DIR)/logs/asap7/cedar_daq/base/pnr_check.log
	@TMPDIR=/tmp $(PNR_ORFS) run RUN_SCRIPT=$(CURDIR)/flow/pnr_check.tcl \
		RUN_LOG_NAME_STEM=pnr_check >/dev/null 2>&1 || true
	@log=$(PNR_DIR)/logs/asap7/cedar_daq/base/pnr_check.log; \
	test -f $$log || { echo "pnr: the check wrote no log" >&2; exit 1; }; \
	grep -E '^(cells|cell area|unrouted|router DRC|WC|BC|port delays|pnr-check)' $$log; \
	tail -n 1 $$log | grep -qx 'pnr-check: passed'

# The flow's own make rule re-synthesizes when a source is newer than the netlist.
gate-netlist:
	@$(need-flow)
	@TMPDIR=/tmp $(PNR_ORFS) synth >/dev/null

# One top-level test on the synthesized netlist, with the bench and scoreboard of tb/top.
gate-test: gate-netlist
	@$(call need,verilator)
	@mkdir -p build/gate
	@verilator $(SIM_FLAGS) -Wno-lint -Wno-style --top-module tb_gate -f tb/gate/files.f \
		$(GATE_CELL_MODELS) $(GATE_NETLIST) --Mdir build/gate/verilator -o Vtb_gate \
		>build/gate/build.log 2>&1 || { echo "gate-test: build FAILED (build/gate/build.log)" >&2; \
		grep -E '%Error' build/gate/build.log | head -20 >&2; exit 1; }
	@build/gate/verilator/Vtb_gate +test=$(GATE_TEST) +seed=$(GATE_SEED) \
		+verilator+seed+$(GATE_SEED) +verilator+rand+reset+2 >build/gate/test.log 2>&1; \
	status=$$?; tail -n 5 build/gate/test.log; \
	[[ $$status == 0 ]] && grep -q 'TEST PASSED' build/gate/test.log

# From X: Icarus starts every flop and the macro model unknown; the bench fails on an X or
# Z on a control output after reset.
gate-x: gate-netlist
	@$(call need,iverilog)
	@mkdir -p build/gate
	@iverilog -g2012 -o build/gate/gate_x.vvp -s tb_gate_x tb/gate/tb_gate_x.sv \
		rtl/sim/fakeregfile_128x64.sv $(GATE_CELL_MODELS) $(GATE_NETLIST) \
		>build/gate/gate_x_build.log 2>&1 || { cat build/gate/gate_x_build.log | head -20 >&2; \
		echo "gate-x: build FAILED" >&2; exit 1; }
	@vvp -n build/gate/gate_x.vvp >build/gate/gate_x.log 2>&1; status=$$?; \
	tail -n 5 build/gate/gate_x.log; [[ $$status == 0 ]] && grep -q 'TEST PASSED' build/gate/gate_x.log
