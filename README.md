# cedar-daq

cedar-daq is the digital part of a small readout chip for the pulse digitizer of a spacecraft
radiation monitor, in SystemVerilog for ASAP7 at one 400 MHz clock. It takes up to 16
channels of 14-bit samples at 100 MS/s each, runs each channel through a baseline tracker,
two IIR low-pass sections and a peak detector on four shared time-division datapaths, packs
the resulting event records into 1024-word blocks in external SRAM through a request/grant
memory port, and executes commands that flight software leaves in a shared-memory mailbox,
including 24-bit SPI frames to the front-end ADCs, clock manager and offset DAC. The
specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Build and test

Tools: Verilator 5.052, slang, Yosys with the `read_slang` frontend, Verible
(`verible-verilog-format`), GNU make, a C++ compiler and Python 3 with `venv`. Each target
stops with an error when a tool it needs is missing.

```
make venv               # Python environment for the py tests in build/venv (NumPy, SciPy)
make lint test elab     # the checks CI runs
.ci/run                 # CI: checks the tools, make venv, then make lint test elab
make synth-timing       # layout-flow synthesis and slow-corner setup check (needs FLOW_HOME)
```

- `make lint`: `verilator --lint-only -Wall` and `slang` (warnings are errors) over
  `rtl/sim.f` with top `cedar_daq`, then `verible-verilog-format --verify` on every `.sv` and
  `.svh` file under `rtl/` and `tb/`.
- `make test`: builds each bench named in the `tb/<bench>/tests.list` files once (into `build/sim/<bench>/`),
  runs every test with a 300 s limit, writes logs to `build/sim/logs/<test>.log`, prints one
  line per test and closes with `N passed, N failed`. `make test BENCH=ram` or
  `make test TESTS="ram_sweep sync_directed"` runs a subset.
- `make elab`: Yosys reads `rtl/synth.f` through `read_slang` with top `cedar_daq`, runs
  `hierarchy -check`, `proc` and `flatten`, and fails on any latch, combinational loop,
  undriven or multiply driven net. The RAM macro is a black box (`rtl/macros/`).
- `make synth-timing`: the OpenROAD flow's synthesis of `cedar_daq` for ASAP7
  (`flow/config.mk`, `constraints/cedar_daq.sdc`) into `build/timing/`, then OpenSTA at the
  slow corner on the netlist (ideal clock, no wires): worst setup slack per path group and per
  unit; fails on negative slack. Takes about five minutes.
- `TOP=<module>` (with `PARAMS="NAME=VALUE ..."`) points lint and elab at one module, for
  example `make elab TOP=cedar_ram_1r1w PARAMS="DEPTH=384 WIDTH=40"`.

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
| `rtl/` | the design, one module per file; `synth.f` (synthesis list), `sim.f` (adds simulation models) |
| `rtl/sim/` | simulation model of the ASAP7 `fakeregfile_128x64` macro |
| `rtl/macros/` | port-only black box of the macro for elaboration |
| `rtl/lint/` | project-wide Verilator waivers |
| `tb/` | one folder per bench (`tb_<bench>`, `files.f`), shared classes in `tb/common/`, `tests.list` per bench|
| `model/` | C reference model (`model/*.c`), its DPI-C glue (`model/dpi/`), selftests and a stand-alone driver (`model/tools/`) |
| `tests/python/` | py tests: model selftest, SciPy `lfilter` cross-check |
| `constraints/` | timing constraints (`cedar_daq.sdc`) |
| `flow/` | OpenROAD flow settings for ASAP7 and the synthesis timing check |
| `scripts/` | test runner, Python requirements |

## Lint waivers

A waiver sits on the line it concerns, as `// verilator lint_off RULE` with its reason after
it, and is closed with `lint_on`. Three project-wide Verilator waivers live in
`rtl/lint/verilator.vlt`, each with its reason: unused constants of the shared package,
`rst_ni` sampled by the `disable iff` of concurrent assertions in modules whose flops use it
as an asynchronous reset, and the reset synchronizer's output flop driving asynchronous
resets. slang runs with `-Wextra -Werror`; unused signals are left to
Verilator.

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
| `merge_fifo_depth` | 8 | 2, 4 or 8 records |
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
C reference model in `model/` (datapath, block packer, command decoder) or, for timing and
protocol checks, from references the benches write from the specification. Every bench starts
from random initial state and runs with the design's assertions on.

| bench | DUT | tests | what they check and measure |
|---|---|---|---|
| `sync`, `ram` | wrappers | 3 + 3 | synchronizer and reset-synchronizer latency against edge-counting models; RAM against an array model, read and write of one address in one cycle |
| `capture` | strobe generator, sample capture (16, 6 and 1 channels) | 4 | strobe phase, 48-bit timestamp including its segment carries and wrap (bench-side preset), capture edge, slot order, resets in operation |
| `dp` | one channel datapath | 20 + 2 py | every stage output of every slot and every record against the model; DC steps and the baseline re-seed, pulses of both polarities, amplitude sweep (prints effective bits against the 12-bit target), over-range codes, simultaneous pulses, coefficient change mid-pulse and on all channels, long pulse, run gating, reset in operation, throughput (samples in and out), timestamp wrap; py: model selftest, SciPy `lfilter` cross-check against the specification's bound |
| `arbiter` | memory arbiter | 6 | round robin, no switch while waiting, read limit, in-order routing, stray `rvalid` |
| `writer`, `writer_small` | merge, staging, block writer, arbiter (default and a small configuration) | 24 + 20 | blocks against the block-packer model: one word per cycle with grant high (prints words per cycle), random grant withholding (order, no partial exposure), grant withheld until staging fills (whole-record drops, flag and count), ring full (poll spacing, the ring-full flag every cycle of the wait), stream with a count and until stop, stop with a partial block, flush timeout, span limit, merge order and merge-FIFO drops, a flush during a stream (ring full, and swept around the gap between two blocks), reset in operation |
| `cmd` | command controller | 16 | every opcode, echo lengths, every unassigned opcode, bad sync, bad lengths with recovery, refusals, bank hold rule, doorbell overrun, counters and their carries, reset in operation, random command mixes, against the command model |
| `spi` | SPI master with the three part models | 5 | frames to each part, read turnaround, sampling at the rising edge (strict part model), SCLK period against `sclk_div`, refused preselection byte, resets |
| `top` | `cedar_daq` (default and a 13-channel configuration) | 30 | end to end with the payload-computer model, SRAM model, SPI part models and scoreboard: echo, stream, full rate on all channels (samples in and processed, zero dropped, records bit-exact), simultaneous pulses, coefficient change mid-pulse, SPI read and write, refused byte, bad commands and recovery, grant withheld until staging fills, ring full, reset in operation, random initial state, random mix of commands and pulses, timestamp carry |

Measured figures, from `make test` (logs in `build/sim/logs/`): the datapath keeps at least
13.1 effective bits from 4 to 16000 codes on every registered seed of the amplitude sweep
(target 12); with all four slots busy every sample in has its output; the full-rate
top-level test processes every sample of 16 channels and matches 4425 of 4425 records with
the model; the block writer issues 1025 words in 1025 cycles with grant always high (target
one word per cycle). `make synth-timing` (layout-flow synthesis, slow corner, ideal clock,
no wires) gave 77,393 cells and a worst setup slack of +672 ps at 2500 ps (a path from
`mem_gnt_i` into the command controller; the worst register-to-register path, an IIR
multiply, has +835 ps); placement and routing have not been run. `.ci/run` in a fresh clone,
restricted to two cores, took 7 min 5 s for lint, 133 tests and elab (target 10 minutes).

## Known issues

- `make pnr` (placement, routing, both corners, gate-level test) does not exist yet; the
  400 MHz target is checked only after synthesis by `make synth-timing`, without wires, clock
  tree or hold analysis.
- `make coverage`, `make formal` and `make mutants` do not exist yet; the specification's
  cover points are exercised by the tests listed above but not measured.
- Timestamp recovery (specification, Record layout): the header's block timestamp is derived
  from the current time and the first record's low 32 bits, which is exact only while a
  record spends less than 2^32 sample periods (42.9 s) between its maximum and leaving
  staging; a memory that withholds grant, or a consumer that keeps the ring full, for that
  long makes it ambiguous.
- Baseline re-seed (specification, Baseline tracker): a real pulse longer than
  `long_pulse_limit` re-seeds the tracker at the pulse level; when the pulse ends the tracker
  freezes again for up to `long_pulse_limit` samples, during which the channel detects no
  pulses. A pulse near the threshold that reaches the limit may be reported as an ordinary
  record rather than a long pulse, because the filters lag the tracker. The re-seed counts
  consecutive samples beyond the guard of either sign, so at pulse rates where the input does
  not come back within the guard between pulses (pile-up of tails) for `long_pulse_limit`
  samples, the tracker re-seeds inside a pulse and that pulse's peak is reduced or lost; the
  guard and the limit have to suit the pulse shape and rate (the datapath amplitude-sweep
  stimulus showed it at a guard of 2 codes).
- Not simulated, too long to reach: saturation of the 32-bit status counters, the 48-bit
  sample counter and the 16-bit gap count. Ring sizes above 8 blocks, `flush_timeout` at the
  top level and fewer than 8 channels at the top level are not tested (the writer and capture
  benches cover the timeout and small channel counts at unit level).
- When merge-FIFO drops and staging drops fall in one burst, the benches check the drop
  counts by bounds, because the specification lets the gap flag land on a record accepted
  before the dropped one.
- A doorbell edge during the reply interrupt pulse is not tested on its own.
- Verilator 5.052 workarounds in the benches and assertions: a field of the packed `cfg_t`
  passed straight into a class constructor can carry stray upper bits, so benches copy fields
  into typed locals and the SRAM model masks addresses to 24 bits; `$past`/`$stable` of a
  signal declared inside a generate loop share one history across iterations, so such
  assertions sample module-level arrays.
- The capture bench presets the timestamp through a hierarchical write and turns all
  assertions off for three edges around each preset.
