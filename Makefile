# cedar-daq: lint, simulation tests and elaboration checks of the design.
# TOP names the module that lint and elab check (default: the block's top); PARAMS takes
# NAME=VALUE parameter overrides for it. TESTS and BENCH narrow `make test`.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

TOP ?= cedar_daq
PARAMS ?=
TESTS ?=
BENCH ?=
PYTHON ?= python3
# A top in a subfolder of rtl/ (a companion block) has its file lists beside it.
TOP_FILE ?= $(firstword $(wildcard rtl/$(TOP).sv rtl/*/$(TOP).sv))
TOP_DIR = $(patsubst %/,%,$(dir $(TOP_FILE)))

NPROC ?= $(shell nproc 2>/dev/null || echo 2)
SYNTH_F = $(TOP_DIR)/synth.f
SIM_F = $(TOP_DIR)/sim.f
# Elaboration reads the synthesis list plus port-only black boxes of the RAM macros, never the
# simulation models: the layout flow likewise takes the macros from their Liberty views.
MACRO_BB := $(sort $(wildcard rtl/macros/*_bb.sv))
# Project-wide Verilator waivers, each with its reason inside the file.
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
# slang adds its own checks to Verilator's; unused signals are left to Verilator -Wall, which
# also sees partly unused vectors.
SLANG_FLAGS := -q --error-limit=0 -Wextra -Werror
FORMAT_FILES = $(shell find rtl tb \( -name '*.sv' -o -name '*.svh' \) | sort)

# Simulation build of a bench. Warnings stay visible in the build log but do not stop a
# testbench build (the RTL gets -Wall under lint); an elaboration-time $error does.
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--x-initial unique --x-assign unique --timescale 1ns/1ps -CFLAGS -O1 -j $(NPROC)

# Built simulations must not be tuned to the build host.
ifneq ($(findstring -march=native,$(CFLAGS) $(CXXFLAGS) $(CPPFLAGS)),)
$(error -march=native found in CFLAGS/CXXFLAGS/CPPFLAGS; remove it)
endif

YOSYS_LATCHES := t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH_* t:$$_DLATCHSR_*
ELAB_SCRIPT = read_slang --ignore-assertions -f $(SYNTH_F) $(MACRO_BB) --top $(TOP) \
	$(foreach param,$(PARAMS),-G $(param)); \
	hierarchy -check -top $(TOP); proc; flatten; \
	select -assert-none $(YOSYS_LATCHES); check -assert

need = command -v $(1) >/dev/null || { echo "error: $(1) not found on PATH" >&2; exit 1; }

.PHONY: help lint test elab coverage mutants venv clean check-top FORCE

help:
	@echo "make lint test elab   lint, simulation tests and elaboration (what CI runs)"
	@echo "make coverage         line, branch and cover-point coverage of the RTL over the tests"
	@echo "make mutants          30 deliberate RTL faults on copies, each against its test"
	@echo "make venv             Python environment for the py tests (build/venv)"
	@echo "make synth-timing     layout-flow synthesis + slow-corner setup check (needs FLOW_HOME)"
	@echo "make formal           SymbiYosys proofs of the control properties (formal/)"
	@echo "make pnr              layout flow to a routed layout and its sign-off check (needs FLOW_HOME)"
	@echo "make gate-test        one top-level test on the synthesized netlist (Verilator)"
	@echo "make gate-x           synthesized netlist from unknown state in Icarus: control outputs known"
	@echo "make clean            remove build/"
	@echo "TOP=<module> PARAMS='NAME=VALUE ...' TESTS='<test> ...' BENCH='<bench> ...'"

check-top:
	@test -f "$(TOP_FILE)" -a -f "$(SYNTH_F)" -a -f "$(SIM_F)" || { echo "error: top module" \
		"'$(TOP)' has no file rtl/$(TOP).sv or rtl/*/$(TOP).sv with synth.f and sim.f beside it;" \
		"lint and elab cannot run (set TOP=<module> to check another module)" >&2; exit 1; }

lint: check-top
	@$(call need,verilator)
	@$(call need,slang)
	@$(call need,verible-verilog-format)
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) --top-module $(TOP) \
		$(addprefix -G,$(PARAMS)) -f $(SIM_F)
	slang $(SLANG_FLAGS) --top $(TOP) $(foreach param,$(PARAMS),-G $(param)) -f $(SIM_F)
	@status=0; for file in $(FORMAT_FILES); do \
		verible-verilog-format --verify "$$file" >/dev/null || status=1; \
	done; [[ $$status == 0 ]] || echo "format: run verible-verilog-format --inplace on the files above" >&2; \
	exit $$status
	@echo "lint: $(TOP) clean"

elab: check-top
	@$(call need,yosys)
	@yosys -p 'help read_slang' >/dev/null 2>&1 || { echo "error: yosys lacks read_slang" >&2; exit 1; }
	@mkdir -p build/elab
	@yosys -q -l build/elab/$(TOP).log -p '$(ELAB_SCRIPT)' >/dev/null 2>&1 || \
		{ grep -E 'Warning|ERROR|error:' build/elab/$(TOP).log >&2; \
		  echo "elab: $(TOP) FAILED (log build/elab/$(TOP).log)" >&2; exit 1; }
	@echo "elab: $(TOP) has no latch, combinational loop, undriven or multiply driven net"

test:
	@$(call need,verilator)
	@TESTS='$(TESTS)' BENCH='$(BENCH)' scripts/run_tests.sh

# sim-build-<bench>: tb/<bench>/files.f with top tb_<bench>, into build/sim/<bench>/.
# Verilator skips the rebuild when no source changed; a failed build removes the old binary
# so that it is never run stale.
sim-build-%: FORCE
	@$(call need,verilator)
	@mkdir -p build/sim/$*
	@verilator $(SIM_FLAGS) --top-module tb_$* -f tb/$*/files.f --Mdir build/sim/$* \
		-o Vtb_$* >build/sim/$*/build.log 2>&1 || { rm -f build/sim/$*/Vtb_$*; \
		echo "build of bench $* FAILED (log build/sim/$*/build.log):" >&2; \
		grep -E '%Error' build/sim/$*/build.log | head -20 >&2; exit 1; }

# cov-build-<bench>: the same bench with Verilator's line, branch and cover-property points,
# into build/cov/<bench>/.
# The instrumented top-level bench had not compiled after 50 minutes at -O1 on a loaded machine
# and compiled in two minutes at -O0, so coverage builds take -O0 (gcc's last -O wins).
COV_FLAGS := $(SIM_FLAGS) --coverage-line --coverage-user -CFLAGS -O0

cov-build-%: FORCE
	@$(call need,verilator)
	@mkdir -p build/cov/$*
	@verilator $(COV_FLAGS) --top-module tb_$* -f tb/$*/files.f --Mdir build/cov/$* \
		-o Vtb_$* >build/cov/$*/build.log 2>&1 || { rm -f build/cov/$*/Vtb_$*; \
		echo "coverage build of bench $* FAILED (log build/cov/$*/build.log):" >&2; \
		grep -E '%Error' build/cov/$*/build.log | head -20 >&2; exit 1; }

# Coverage of the RTL over every sim test not marked xfail; fails under the specification's
# figures or on a cover point never hit (scripts/coverage.sh).
coverage:
	@$(call need,verilator)
	@$(call need,verilator_coverage)
	@scripts/coverage.sh

# Deliberate one-line RTL faults of tests/mutants/mutants.tsv, each on a copy of the tree
# under build/mutants/, against the test named for it (scripts/mutants.sh).
mutants:
	@$(call need,verilator)
	@scripts/mutants.sh

venv: build/venv/.installed

build/venv/.installed: scripts/requirements.txt
	@$(call need,$(PYTHON))
	test -x build/venv/bin/python || $(PYTHON) -m venv build/venv
	PIP_CACHE_DIR=$(CURDIR)/build/pip-cache build/venv/bin/python -m pip install -q \
		-r scripts/requirements.txt
	touch $@

clean:
	rm -rf build

FORCE:

include flow/synth_timing.mk
include formal/formal.mk
include flow/pnr.mk
