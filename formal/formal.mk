# cedar-daq: formal proofs (make formal), included by the Makefile.
# SymbiYosys proofs: formal/<unit>/<unit>.sby, every task of it into build/formal/<unit>_<task>/.
# A task passes only on sby's status PASS: FAIL, UNKNOWN, ERROR, TIMEOUT or no status fails it.
FORMAL_UNITS := spi_master channel_dp staging_fifo record_merge record_feed block_writer \
	mem_arbiter cmd_ctrl
FORMAL_JOBS ?= 4
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc boolector

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_UNITS))
	@echo "formal: every task of $(FORMAL_UNITS) proved"

formal-%: FORCE
	@for tool in $(FORMAL_TOOLS); do $(call need,$$tool); done
	@yosys -p 'help read_slang' >/dev/null 2>&1 || \
		{ echo "error: yosys lacks read_slang" >&2; exit 1; }
	@test -f formal/$*/$*.sby || { echo "error: no formal/$*/$*.sby" >&2; exit 1; }
	@mkdir -p build/formal
	@rm -rf build/formal/$*_* build/formal/$*.log
	@tasks=$$(sby --dumptasks formal/$*/$*.sby); \
	[[ -n $$tasks ]] || { echo "error: formal/$*/$*.sby lists no task" >&2; exit 1; }; \
	sby -f -j $(FORMAL_JOBS) --prefix build/formal/$* formal/$*/$*.sby \
		>build/formal/$*.log 2>&1 || true; \
	status=0; for task in $$tasks; do \
		result=($$(cat build/formal/$*_$$task/status 2>/dev/null || echo NO-STATUS)); \
		echo "formal: $* $$task $${result[0]} ($${result[2]:-?} s of solver time)"; \
		[[ $${result[0]} == PASS ]] || status=1; \
	done; \
	[[ $$status == 0 ]] || echo "formal: $* FAILED (log build/formal/$*.log)" >&2; \
	exit $$status
