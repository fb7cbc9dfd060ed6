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
| `model/` | C reference model and its DPI-C glue |
| `scripts/` | test runner, Python requirements |

## Lint waivers

A waiver sits on the line it concerns, as `// verilator lint_off RULE` with its reason after
it, and is closed with `lint_on`. Two project-wide Verilator waivers live in
`rtl/lint/verilator.vlt`, each with its reason: unused constants of the shared package, and
`rst_ni` sampled by the `disable iff` of concurrent assertions in modules whose flops use it
as an asynchronous reset. slang runs with `-Wextra -Werror`; unused signals are left to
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

## Known issues

None recorded yet.
