# cedar-daq

cedar-daq is the digital part of a small readout chip for the pulse digitizer of a spacecraft
radiation monitor, in SystemVerilog for ASAP7 at one 400 MHz clock. It takes up to 16
channels of 14-bit samples at 100 MS/s each, runs each channel through a baseline tracker,
two IIR low-pass sections and a peak detector on four shared time-division datapaths, packs
the resulting event records into 1024-word blocks in external SRAM through a request/grant
memory port, and executes commands that flight software leaves in a shared-memory mailbox,
including 24-bit SPI frames to the front-end ADCs, clock manager and offset DAC, and register
access to companion blocks. The specification is in `doc/` (reStructuredText, start at
`doc/index.rst`).

Companion blocks for the same instrument are blocks of their own, each with its own top, file
lists, benches and specification chapter, sharing the project's wrappers, register-port
structs and block writer: waveform-window capture (`cedar_wave`), coincidence trigger
(`cedar_coinc`), timestamp synchronizer (`cedar_tsync`) and triple-redundant configuration
store (`cedar_tmr_store`). See [Companion blocks](#companion-blocks).

## Build and test

Tools: Verilator 5.052, slang, Yosys with the `read_slang` frontend, Verible
(`verible-verilog-format`), SymbiYosys (`sby`) with `yosys-smtbmc`, `yosys-abc` and Boolector,
GNU make, Perl, a C++ compiler and Python 3 with `venv`; for the layout targets the OpenROAD
flow (`FLOW_HOME`), OpenSTA and Icarus Verilog. Each target stops with an error when a tool it
needs is missing.

```
make venv               # Python environment for the py tests in build/venv (NumPy, SciPy)
make lint test elab     # lint, simulation tests and elaboration
make coverage           # line, branch and cover-point coverage over the test suite
make formal             # SymbiYosys proofs of the key control properties
make mutants            # deliberate one-line RTL faults, each caught by its named test
.ci/run                 # CI: checks the tools, make venv, lint test elab (also of each
                        # companion top), coverage, formal, mutants
make synth-timing       # layout-flow synthesis and slow-corner setup check (needs FLOW_HOME)
make pnr                # layout flow to a routed layout and its sign-off check (needs FLOW_HOME)
make gate-test          # one top-level test on the synthesized netlist (Verilator)
make gate-x             # the synthesized netlist from unknown state (Icarus)
```

- `make lint`: `verilator --lint-only -Wall` and `slang` (warnings are errors) over the top's
  `sim.f` (`rtl/sim.f` for `cedar_daq`), then `verible-verilog-format --verify` on every `.sv`
  and `.svh` file under `rtl/` and `tb/`.
- `make test`: builds each bench named in the `tb/<bench>/tests.list` files once (into
  `build/sim/<bench>/`), runs every test with a 300 s limit, writes logs to
  `build/sim/logs/<test>.log`, prints one line per test and closes with `N passed, N failed`.
  `make test BENCH=ram` or `make test TESTS="ram_sweep sync_directed"` runs a subset.
- `make elab`: Yosys reads the top's `synth.f` through `read_slang`, runs `hierarchy -check`,
  `proc` and `flatten`, and fails on any latch, combinational loop, undriven or multiply driven
  net. The RAM macros are black boxes (`rtl/macros/`).
- `TOP=<module>` (with `PARAMS="NAME=VALUE ..."`) points lint and elab at another module; a top
  in `rtl/<block>/` takes the `synth.f` and `sim.f` beside it, for example
  `make lint elab TOP=cedar_wave`.
- `make coverage`: every bench built again with Verilator's line, branch and cover-property
  points (`build/cov/`, C++ at -O0), every sim test not marked `xfail` run, the data merged with
  `verilator_coverage`; prints line and branch figures per RTL file and for the design and fails
  under 90 % of either, on a failing test, or on a cover point of the test plan that is never
  hit. Exclusions, each with its reason: `tb/cov/exclusions.txt`.
- `make formal`: the SymbiYosys tasks of `formal/<unit>/` (harness, `.sby`); each task must end
  PASS, anything else fails the target. The test plan's formal section lists each property,
  its harness, mode and the unit's matching concurrent assertion.
- `make mutants`: `scripts/mutants.sh` applies each deliberate RTL fault of
  `tests/mutants/mutants.tsv` to its own copy of the tree (`build/mutants/<id>/`), checks the
  old text is on its line, builds the named test's bench and runs that test, which must fail; a
  build error or a wall-clock time-out is no kill. The table's header records the draw.
- `make synth-timing`: the OpenROAD flow's synthesis of `cedar_daq` for ASAP7
  (`flow/config.mk`, `constraints/cedar_daq.sdc`) into `build/timing/`, then OpenSTA at the
  slow corner on the netlist (ideal clock, no wires): worst setup slack per path group and per
  unit; fails on negative slack.
- `make pnr`: the stock flow through floorplan, placement, clock tree, routing and finishing
  into `build/pnr/`, then `flow/pnr_check.tcl` on the result, which prints cells, area,
  utilization, unrouted nets, router DRC count, worst and total setup and hold slack at the WC
  and BC corners and, apart, the worst setup and hold slack of the paths from the inputs and to
  the outputs, and fails on any unrouted net, DRC violation, negative slack, port without a
  delay, or a result it cannot read. `PNR_CORES` sets the flow's threads. The constraints give
  every port a maximum delay of 40 % of the cycle and a minimum of 0 ps, a driving cell and a
  load (specification: overview, port timing).
- `make gate-test`: `tb/gate/tb_gate.sv` runs one top-level test (default `full_rate`,
  `GATE_TEST=`) on the flow's synthesized netlist with the platform's standard-cell Verilog
  models and the project's model of the RAM macro, through the top-level bench's environment
  and scoreboard (the pin assertions and counter presets of `tb/top`, which reach into the RTL
  hierarchy, are left out).
- `make gate-x`: `tb/gate/tb_gate_x.sv` in Icarus, every flop and the macro unknown at start,
  `rst_ni` asserted: fails on an X or Z on the interrupts, memory request, register-port select
  and enable, SPI clock, chip select and SDIO output enable, or the sample strobe, from the
  first clock edge in reset to 400 cycles after it.

Test list format (`tb/<bench>/tests.list`, one per bench), one test a line, `#` starts a comment line:

```
[xfail] sim <name> <bench> <seed> [plusargs...]
[xfail] py <name> <script.py> [args...]
```

A sim test runs `build/sim/<bench>/Vtb_<bench>` with `+seed=<seed> +verilator+seed+<seed>
+verilator+rand+reset+2` and passes when it exits 0 and prints `TEST PASSED`. A py test runs
with `build/venv/bin/python` and passes on exit 0. A line marked `xfail` is a known failure:
it is reported on its own line and not counted as failed.

## Layout

| path | contents |
|---|---|
| `rtl/` | cedar_daq and the shared units, one module per file; `synth.f` (synthesis list), `sim.f` (adds simulation models) |
| `rtl/wave/`, `rtl/coinc/`, `rtl/tsync/`, `rtl/tmr/` | the companion blocks, each with its own package, `synth.f` and `sim.f` |
| `rtl/sim/` | simulation models of the ASAP7 `fakeregfile_128x64` and `fakeram7_256x256` macros |
| `rtl/macros/` | port-only black boxes of the macros for elaboration |
| `rtl/lint/` | project-wide Verilator waivers |
| `tb/` | one folder per bench (`tb_<bench>`, `files.f`, `tests.list`), shared classes in `tb/common/`, coverage checkers in `tb/cov/`, gate-level benches in `tb/gate/` |
| `model/` | C reference models (`model/*.c`), their DPI-C glue (`model/dpi/`), selftests and a stand-alone driver (`model/tools/`) |
| `tests/python/` | py tests: model selftest, SciPy `lfilter` cross-check |
| `tests/mutants/` | the deliberate-fault table of `make mutants` |
| `formal/` | SymbiYosys harnesses, one folder per unit |
| `constraints/` | timing constraints, one SDC per block |
| `flow/` | OpenROAD flow settings for ASAP7 (`config.mk`, one folder per companion), the synthesis timing check and the layout sign-off check |
| `scripts/` | test runner, coverage and mutant scripts, Python requirements |

## Lint waivers

A waiver sits on the line it concerns, as `// verilator lint_off RULE` with its reason after
it, and is closed with `lint_on`. Three project-wide Verilator waivers live in
`rtl/lint/verilator.vlt`, each with its reason: unused constants of the shared package,
`rst_ni` sampled by the `disable iff` of concurrent assertions in modules whose flops use it
as an asynchronous reset, and the reset synchronizer's output flop driving asynchronous
resets. slang runs with `-Wextra -Werror`; unused signals are left to Verilator.

## Configuration

`cedar_daq` has one parameter, `CFG` of type `cedar_pkg::cfg_t`, default
`cedar_pkg::CFG_DEFAULT`. The specification's block overview explains each field.

| field | default | range |
|---|---|---|
| `channels` | 16 | 1 .. 16 |
| `sclk_div` | 100 | even, 8 .. 65534 (SCLK = clk / sclk_div) |
| `mailbox_base` | 0x000000 | 24-bit word address; 16 words |
| `reply_base` | 0x000010 | 24-bit word address; 16 words |
| `ctrl_base` | 0x000020 | 24-bit word address; +0 producer index, +1 consumer index |
| `ring_base` | 0x000400 | multiple of 1024 |
| `ring_blocks` | 8 | power of two, 1 .. 256 |
| `staging_depth` | 256 | 128, 256, 512 or 1024 records |
| `merge_fifo_depth` | 8 | 4 or 8 records |
| `presel_adc` | 0x80 | any byte, distinct from the other two |
| `presel_clk` | 0x84 | any byte, distinct from the other two |
| `presel_dac` | 0x85 | any byte, distinct from the other two |
| `poll_interval` | 256 | 1 .. 65535 cycles |
| `irq_pulse_cycles` | 16 | 1 .. 255 cycles |
| `flush_timeout` | 0 | 0 (off) or 1 .. 2^32-1 sample periods |
| `long_pulse_limit` | 4096 | 2 .. 65535 samples |
| `max_reads` | 4 | 1 .. 4 outstanding reads |

## Tests

`make test` runs every test of the `tb/<bench>/tests.list` files. Expected values come from the
C reference models in `model/` or, for timing and protocol checks, from references the benches
write from the specification. Every bench starts from random initial state and runs with the
design's assertions on.

| bench | DUT | tests | what they check and measure |
|---|---|---|---|
| `sync`, `ram` | wrappers | 3 + 3 | synchronizer and reset-synchronizer latency against edge-counting models; RAM against an array model, read and write of one address in one cycle |
| `capture` | strobe generator, sample capture (16, 6 and 1 channels) | 4 | strobe phase, 48-bit timestamp including its segment carries and wrap (bench-side preset), capture edge, slot order, resets in operation |
| `dp` | one channel datapath | 20 + 2 py | every stage output of every slot and every record against the model; DC steps and the baseline re-seed, pulses of both polarities, amplitude sweep (prints effective bits against the 12-bit target), over-range codes, simultaneous pulses, coefficient change mid-pulse and on all channels, long pulse, run gating, reset in operation, throughput, timestamp wrap; py: model selftest, SciPy `lfilter` cross-check against the specification's bound |
| `arbiter` | memory arbiter with 2, 4 and 6 masters | 18 | against a cycle-by-cycle reference of the specification's rules: round robin from the last acceptance, no switch while waiting, read limit, in-order routing, stray `rvalid` |
| `writer`, `writer_small`, `writer_ring32`, `writer_ring256` | merge, staging, record feed, block writer, arbiter (default, a small, a 32-block and a 256-block ring) | 32 + 27 + 8 + 7 | blocks against the block-packer model: one word per cycle with grant high, random grant withholding (order, no partial exposure), grant withheld until staging fills, ring full and its wrap at 32 and 256 blocks, stream, stop with a partial block, flush timeout, span limit, merge order and drops, the record-age limit by a time-base jump (aged records dropped, counted, flagged; block timestamp exact), a record on every channel in one period, the sustained record rate against the specification, 16-bit drop-count saturation, reset in operation |
| `writer_words`, `writer_words_max` | the shared block writer alone on its word-stream interface | 11 + 8 | companion-style records of 1 to 133 and of 1016 words, block type 0x03, random drops, timestamps and grant, flush, flush timeout, span limit, ring full, reset; every padded close justified |
| `cmd` | command controller | 18 | every opcode, echo lengths, every unassigned opcode, bad sync, bad lengths with recovery, refusals, bank hold rule, doorbell overrun, counters, register access (read, write, slave error, ready in the last access cycle, timeout, late ready ignored, reset during a transfer), reset in operation, random command mixes, against the command model |
| `spi` | SPI master with the three part models | 5 | frames to each part, read turnaround, sampling at the rising edge, SCLK period against `sclk_div`, refused preselection byte, resets |
| `top` | `cedar_daq` in four configurations (default; 13 channels; 1 channel with a flush timeout; 5 channels with a 64-block ring), each register port through `cedar_reg_decoder` to register-file slave models | 51 | end to end with the payload-computer, SRAM, SPI part and register models and the scoreboard: echo, stream, full rate (zero dropped samples, records bit-exact), simultaneous pulses, coefficient change mid-pulse, bank writes held while the bank is busy, SPI read and write, refused byte, bad commands, grant withheld until staging fills, ring full and wrap, flush timeout, doorbell edge at every cycle of the reply pulse, counter saturation by presets, the record rate, register access, reset in operation, random initial state, random mixes |
| `wave`, `wave_sys` | cedar_wave (16 and 1 channels); cedar_wave beside cedar_daq | 43 + 2 | see [cedar_wave](#waveform-window-capture-cedar_wave) |
| `coinc`, `coinc_sys` | cedar_coinc (16 and 5 channels); cedar_coinc driving cedar_wave | 34 + 2 | see [cedar_coinc](#coincidence-trigger-cedar_coinc) |
| `tsync`, `tsync_sys` | cedar_tsync; cedar_tsync beside cedar_daq | 25 + 2 | see [cedar_tsync](#timestamp-synchronizer-cedar_tsync) |
| `tmr` | cedar_tmr_store (four configurations) | 37 | see [cedar_tmr_store](#triple-redundant-configuration-store-cedar_tmr_store) |

Measured figures of cedar_daq, from `make test` (logs in `build/sim/logs/`): the datapath keeps
at least 13.1 effective bits from 4 to 16000 codes on every registered seed of the amplitude
sweep (target 12); the full-rate top-level test processes every sample of 16 channels with
every record bit-exact (also at 1 and 5 channels); the block writer issues 1025 words in 1025
cycles with grant always high (target one word per cycle); the record path passes a record on
every channel in one period without a drop, at the spacing the specification states (16
channels: bursts 9, 5 and 4 periods apart, 3440 of 3440 records), and sustains 1.973 records
per sample period into an 8-block ring with grant high (specification: at most 1.975); the
flush timeout pads a block 5998 cycles after it opened (1500 periods, window 5996 to 6012).

Closure figures. `make coverage` (2026-12-19, in `.ci/run` on 8 cores, before the companions'
register units came to share `cedar_reg_slave_rsp`; the 354 sim tests,
companion blocks included): 99.2 % of lines (714 of 720) and 98.8 % of branches (950 of 962) of
the RTL, every file at or above 90 % of lines and branches but `cedar_reg_decoder` (83.3 % of
branches: one arm) and `cedar_tsync_edge_timing` (85.7 % of lines: one line), 81 of 81 cover
points hit, in 20 min 11 s; a later `.ci/run`, with the cedar_tsync flush mend and its
tests, gave 99.2 % of lines (714 of 720), 98.8 % of branches (941 of 952) and 81 of 81 cover
points. `make formal`: 20 tasks (SPI master, channel datapath, staging FIFO, record merge,
record feed, block writer, memory arbiter, command controller); the test plan's formal
section lists each property, its mode and depth; every task PASS in about 7 minutes. `make mutants` (in that `.ci/run`): 28 of 30 faults killed, m17 and m21 surviving as the
table's two waivers, in 10 min 11 s. In that run m24's row repeated m30's line by mistake; it
now holds the next meaningful line of the draw (the table's header lists the lines passed
over), and `make mutants` on the final table: 28 of 30 killed, m17 and m21
surviving as its waivers, in 10 min 50 s.

## Companion blocks

Each companion block has one configuration struct (`<block>_cfg_t` in its package), a register
slave port (`reg_req_t`/`reg_rsp_t` type parameters, identity and version at address 0,
`slverr` on unmapped or read-only addresses), clock and reset as cedar_daq, the shared
timestamp rule where it time-tags, and, where it writes data, its own memory master, ring,
control area and interrupt through the shared `cedar_block_writer` (specification: companion
blocks, shared conventions). CI lints and elaborates each as its own top
(`make lint elab TOP=<top>`). Flow settings and constraints exist for each
(`flow/<block>/config.mk`, `constraints/<top>.sdc`) but no layout of a companion has been run.

### Waveform-window capture (`cedar_wave`)

Keeps the last 256 sample periods of every channel's raw samples in two 256 x 256-bit history
rings (one-port `fakeram7_256x256` macros behind `cedar_ram_1rw`). On an external trigger
(`trigger_i`, with a programmable latency), a software trigger or a per-channel self-trigger
(level, polarity, hysteresis) it writes one trace record per selected channel (a 5-word header
and the samples, two per word) into its own ring of 1024-word blocks (block type 0x03). Lost
triggers, short pre-triggers, dead time and dropped traces are counted and flagged.
Specification: waveform-window capture. Top `cedar_wave #(CFG, req_t, rsp_t, reg_req_t,
reg_rsp_t)`, files `rtl/wave/`. Tests: `tb/wave` (43: registers, software trigger at every
phase, ring hand-over, window edges P = 0, P = W - 1, W = 1 and 256, settings changed during
capture, self-trigger at its boundaries, external latency, triggers lost while both rings are
busy, ring full, flush, grant stalls, reset in operation, random initial state, random mixes,
every trace checked sample by sample against the C model and the bus) and `tb/wave_sys` (2:
with cedar_daq on one bus and strobe, every record's timestamp at the maximum of its channel's
trace). Readout of a 16-channel, 256-sample window with grant always high: 4,215 cycles
(target at most 4,500), `make test` (`wave_readout_target`).

### Coincidence trigger (`cedar_coinc`)

Per-channel leading-edge discriminators (level, polarity, hysteresis) and hit gates of 1 to 64
sample periods; four terms, each a require mask with a minimum multiplicity, a veto mask, an
enable and a one-in-N prescale, each firing once on the period its condition becomes true.
`trigger_o` (with `trigger_term_o`) is one strobe period wide, rising 5 cycles after the
capture edge of the crossing sample set and high at the second capture edge after it, so
cedar_wave takes it with an external latency of 2 periods. One three-word coincidence record per
trigger goes to its own ring (block type 0x04); per-channel hit and per-term trigger counters
are latched together at the end of each rate gate, and all settings take effect at the next
gate. Specification: coincidence trigger. Top `cedar_coinc`, files `rtl/coinc/`. Tests:
`tb/coinc` (34: random hits on all channels at full and random rates, every trigger at its
latency and term and none extra, multiplicity and veto edges, gate lengths 1 and 64, prescale 1
and large, counters across gates, register writes mid-gate and at gate boundaries, overload,
ring full, flush, reset in operation, random initial state) and `tb/coinc_sys` (2: cedar_coinc
driving cedar_wave's `trigger_i`, every window holding the crossing sample at its trigger row).
Layout-flow synthesis (not committed as a target) gave 36,615 cells and +906 ps setup slack at
the slow corner before placement.

### Timestamp synchronizer (`cedar_tsync`)

Ties the sample-period count to spacecraft time. The time pulse passes the synchronizer wrapper
and a minimum-width glitch filter; each edge's local time {48-bit sample count, phase} is taken
with the synchronizer's fixed latency removed and checked against the expected period and
tolerance: good, early (flagged, ignored) or missing (a generated pulse, flagged); locked after
N good pulses, lost after M misses. Mission time {seconds, 32-bit fraction} runs from each pulse
at a step a divider computes from the measured period, never backwards but at a time set or
the wrap of the seconds count. One four-word time-correlation record per pulse goes to its own
ring (block type 0x06), with an interrupt; a CMD.flush closes the block open at its request.
Specification: timestamp synchronizer. Top `cedar_tsync`, files `rtl/tsync/`. Tests:
`tb/tsync` (25: edges at random offsets inside the clock period, drift, jitter, early, late,
missing and glitching pulses, lock and holdover sequences, seconds loaded late and not at all,
the seconds wrap, register map, drops, flushes just before pulse events and under withheld
grant, reset in operation, random initial state, a long run; mission time checked against the
C model every cycle) and `tb/tsync_sys` (2: beside cedar_daq, records mapped to mission time).
Measured: the latched local time lies within one cycle of the true edge for every pulse (worst
0.9996 cycles over 1,062 pulses).

### Triple-redundant configuration store (`cedar_tmr_store`)

Keeps `CFG.words` (1 to 128, default 64) words of 32 bits in three flip-flop copies written
together through the register port; reads and the registered parallel output `image_o` take
the bitwise majority. A scrubber visits one word every `SCRUB_INTERVAL` cycles (0 = off),
rewrites disagreeing copies, counts corrections per copy, keeps the last corrected address and
raises `irq_o` (maskable); a register write wins over a scrub of the same word. Control and
scrubber state are triplicated and rewritten from their vote every cycle. Each full pass
computes the zlib CRC-32 of the voted image; a keyed register sequence flips chosen bits of one
copy for self-test. Specification: triple-redundant configuration store. Top
`cedar_tmr_store #(CFG, reg_req_t, reg_rsp_t)`, files `rtl/tmr/`. Tests: `tb/tmr` (37, four
configurations: random single upsets forced into any flip-flop of any copy, data, scrubber
state and control registers, and through the injection port; the voted image and every read
checked against the C model every cycle; every upset repaired within one pass of N x I cycles
and counted once; two copies of one bit upset; writes and injections racing scrubs; interval 0
and 1; pass CRC; register map and slave errors; an abandoned setup; reset in operation; random
initial state; random mixes). Layout-flow synthesis by hand before placement (not a target):
9,372 flip-flops, +775 ps worst setup slack at the slow corner.

## Known issues

- `make pnr` has not passed. With the constraints' minimum port delays of 0 ps (an input may
  change at the clock edge), every input path needs about the clock tree's insertion delay at
  the BC corner (about 330 ps, plus the 50 ps uncertainty) of hold delay. Two layout runs of the
  current RTL (78,439 cells after synthesis), on a copy of the tree: with the platform's cell
  set, the clock-tree step's hold repair inserted 17,499 BUFx2 (105,508 cells, 47 %
  utilization; after it, by placement-parasitic estimates, BC hold at the inputs +1.6 ps, WC
  setup at the inputs +56.4 ps) and global route stopped on congestion (overflow 9,691, beside
  the sample pins). With the hold buffers HB1xp67 .. HB4xp67 allowed (`flow/config.mk`), 7,383
  hold buffers, design area 13,711 um^2 at 46 % utilization, global route without overflow,
  and after it, by global-route parasitic estimates: worst setup slack +64.8 ps at WC (a path
  from an input) and +845.3 ps at BC, worst hold slack +52.4 ps at WC and +0.05 ps at BC; at
  the ports, BC hold +65.3 ps at the inputs and +279.0 ps at the outputs, WC setup +64.8 ps at
  the inputs and +360.8 ps at the outputs. Its detailed routing does not fit the machine's
  24 GB: on eight threads the router held 20.9 GB at 20 % of its first iteration, and on four
  it held 21.8 GB at 60 % (6,658 violations open) and was stopped at 22.9 GB used, before the
  machine ran out; no routed result, DRC count or extracted-parasitic figure exists. The WC
  setup margin at the inputs is small: the hold delay that the BC corner needs costs about four
  times as much at WC. The layout-flow synthesis had refused the RTL since the datapath's
  coefficient-mix check came in (a cross-hierarchy reference, now left out of synthesis). The
  release 1.0 mark waits on a full `make pnr` run.
- `make gate-test` fails: on a synthesized netlist of an earlier state of the RTL (79,166
  cells) the `full_rate` test stopped on the bench's cycle watchdog at 144,000 cycles without a
  further line of output (the RTL run of the same test ends after about 27,000 cycles); not
  diagnosed yet (a run takes about 45 minutes to build and 50 to simulate), and not run on the
  current netlist (78,439 cells). `make gate-x` passed on that earlier netlist and passes on
  the current one.
- CI time: `.ci/run` in a fresh clone (8 cores, empty HOME) took 11 minutes from the start to
  the end of lint, test (356 tests, 0 failed) and elab with the companion tops (target 10
  minutes); the longest single step is the build of the `tmr` bench (one generated C++ file of
  several minutes). In the same run coverage took 20 min 11 s and formal about 7 minutes, and the
  mutants 10 min 11 s; the whole `.ci/run` took 44 min 45 s, over the 30-minute target of the
  six targets. A later run in a fresh clone, beside a layout run on six threads, took 58 min
  28 s in all, about 16 minutes to the end of elab (362 tests, 0 failed), coverage 26 min 16 s
  and mutants 13 min 16 s; those times are not comparable with the targets.
- Formal proofs not closed (checked in simulation by the units' concurrent assertions only):
  the command controller's bounded return to idle (neither PDR nor a bounded check reached the
  bound of 229 cycles) and the record merge's every-record-counted-once accounting (PDR closed
  it once in 9 minutes and timed out on a whitespace-only change, so it is not in
  `make formal`). The test plan's formal section gives the details.
- `make mutants`: two faults are waived (m17, m21: reset values of capture registers that are
  loaded before any read), and m24's first drawn line (the RAM wrapper's read-bank select reset
  value, which no defined output depends on) was passed over as a line that cannot take a
  meaningful fault, the table already holding its two waivers; the table's header says so.
- Baseline re-seed (specification, Baseline tracker): a real pulse longer than
  `long_pulse_limit` re-seeds the tracker at the pulse level; when the pulse ends the tracker
  freezes again for up to `long_pulse_limit` samples, during which the channel detects no
  pulses. A pulse near the threshold that reaches the limit may be reported as an ordinary
  record rather than a long pulse, because the filters lag the tracker. The re-seed counts
  consecutive samples beyond the guard of either sign, so at pulse rates where the input does
  not come back within the guard between pulses (pile-up of tails) for `long_pulse_limit`
  samples, the tracker re-seeds inside a pulse and that pulse's peak is reduced or lost; the
  guard and the limit have to suit the pulse shape and rate.
- When merge-FIFO drops and staging drops fall in one burst, the benches check the drop
  counts by bounds, because the specification lets the gap flag land on a record accepted
  before the dropped one.
- Not simulated: the wrap of the 32-bit producer index (2^32 blocks, no preset hook).
- Bench-side presets: the capture bench presets the timestamp through a hierarchical write and
  turns all assertions off for three edges around each preset; the top-level saturation test
  presets the status counters and the merge's pending gap count by hierarchical writes, with
  the design's assertions off from the gap-count preset until the next drop saturates it (6
  clock edges on the registered seed), because the merge's drop-accounting check does not hold
  across a deposited count.
- Simulation start: with `rst_ni` low from time 0 and no falling edge, Verilator does not run
  the asynchronous-reset branch of a flop until the first clock edge, so for the first cycle
  outputs such as `reg_enable_o` show their random initial value; the benches' register-slave
  models wait for the first reset release. `make gate-x` covers the netlist from unknown
  state.
- Verilator 5.052 workarounds in the benches and assertions: a field of the packed `cfg_t`
  passed straight into a class constructor can carry stray upper bits, so benches copy fields
  into typed locals and the SRAM model masks addresses to 24 bits; `$past`/`$stable` of a
  signal declared inside a generate loop share one history across iterations (or fire
  falsely), so such assertions sample module-level arrays or explicit copies of the previous
  cycle.
- Companion blocks: coverage, formal proofs and mutants cover cedar_daq only; no layout and no
  gate-level check of a companion has been run; cedar_wave and cedar_tsync have not been
  synthesized (cedar_coinc and cedar_tmr_store only by hand, before placement, figures above);
  `cedar_ram_1rw` is tested only through the cedar_wave bench. No system bench yet wires
  cedar_daq's register master through the decoder to the companions' register ports, and none
  merges every block's memory port through one `cedar_mem_arbiter` (the two-block benches give
  each block its own SRAM model; the top-level bench uses register-file slave models).
- cedar_tsync: the flush tests keep every CMD.flush at least 20 cycles from a pulse event (the
  bench's model closes the block at the flush's access cycle and does not follow the record
  source cycle by cycle there), and check STATUS bit 7 (flush pending) only in those tests, with
  32 cycles of slack at each end of a flush. A filter width of 1 with the pin toggling every
  cycle is not modelled; the case of the first synchronizer flop missing an edge (latched one
  cycle late) never occurs in simulation.
- cedar_tmr_store: the output registers (`image_q`, the register response and `irq_q`) and
  the reset synchronizer are not triplicated (an upset there lasts one cycle, or resets the
  block), as its chapter states; the bench applies an `image_q` upset at a falling edge and it
  is reloaded before the next check, so `image_o` is never seen carrying one.
- The pulse-shape discriminator (cedar_psd) of the companion blocks is not built yet.
