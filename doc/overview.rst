Block overview
==============

Units
-----

::

   doorbell_i ─► cedar_sync ─┐                               spi pins
                             ▼                                  ▲
   ┌──────────────────────────────────────┐  frame/rdata  ┌──────┴──────────┐
   │ cedar_cmd_ctrl                       │◄─────────────►│ cedar_spi_master │◄─ cedar_sync ◄─ spi_sdio_i
   │ fetch, validate, execute, reply,     │               └─────────────────┘
   │ status counters, run/stop/stream     │
   └──┬───────────────┬──────────────┬────┘
      │ M0            │ bank writes  │ run, stream, flush
      │               ▼              ▼
      │  sample_i ─► capture ─► dp0..dp3 ─► record_merge ─► staging_fifo ─► block_writer
      │                          (4 ch each)                                   │ M1
      ▼                                                                        ▼
   ┌────────────────────────────────────────────────────────────────────────────────┐
   │ cedar_mem_arbiter ─► mem_req_o ...                 ◄─ mem_gnt_i, mem_rvalid_i  │
   └────────────────────────────────────────────────────────────────────────────────┘
   cedar_strobe_gen: strobe (1 cycle in 4), 48-bit timestamp, sample_strobe_o
   cedar_reset_sync: rst_ni ─► internal reset

======================== =============================================================
unit                     role
======================== =============================================================
``cedar_pkg``            configuration struct, memory types, record and block layouts,
                         opcodes, status codes, fixed-point widths
``cedar_strobe_gen``     sample strobe, phase, 48-bit timestamp
``cedar_sample_capture`` registers all channels on the strobe, feeds each datapath one
                         sample per cycle in slot order, latches the run flag
``cedar_channel_dp``     one shared datapath for four channels (baseline, IIR 1, IIR 2,
                         peak detector) with the channels' coefficient banks
``cedar_baseline``,      the datapath's stages, four cycles each
``cedar_iir_section``,
``cedar_peak_detect``
``cedar_record_merge``   per-datapath record FIFOs, order-keeping merge, drop accounting
``cedar_staging_fifo``   256-record staging buffer on the RAM wrapper
``cedar_record_feed``    record age check and drop, full timestamps, records to the writer
``cedar_block_writer``   block packing, header, CRC, ring, exposure, stream mode, flush
                         (shared with the companion blocks)
``cedar_mem_arbiter``    two masters onto the memory port, in-order read routing
``cedar_cmd_ctrl``       doorbell, mailbox, validation, dispatch, replies, counters
``cedar_spi_master``     one 24-bit 3-wire SPI frame per command
``cedar_sync``,          wrappers: synchronizer, reset synchronizer, RAM
``cedar_reset_sync``,
``cedar_ram_1r1w``
======================== =============================================================

Top-level ports
---------------

``cedar_daq`` has one parameter, ``CFG`` of type ``cedar_pkg::cfg_t`` (default
``CFG_DEFAULT``). ``C`` below is ``CFG.channels``.

==================== ====== ========= ===================================================
port                 dir    width     meaning
==================== ====== ========= ===================================================
``clk_i``            in     1         400 MHz core clock
``rst_ni``           in     1         asynchronous active-low reset (pad)
``doorbell_i``       in     1         asynchronous, high and low for at least two cycles
                                      each; a rising edge starts a command
``reply_irq_o``      out    1         pulse of ``irq_pulse_cycles``: reply written
``block_irq_o``      out    1         pulse of ``irq_pulse_cycles``: block exposed
``sample_strobe_o``  out    1         high one cycle in four; the deserializers load their
                                      next word at the rising edge that ends it
``sample_i``         in     14·C      channel ``c`` in bits ``14c+13 .. 14c``, offset binary
``mem_req_o``        out    1         memory request
``mem_we_o``         out    1         1 write, 0 read
``mem_addr_o``       out    24        word address
``mem_wdata_o``      out    32        write data
``mem_gnt_i``        in     1         request accepted in a cycle with ``req && gnt``
``mem_rvalid_i``     in     1         read data valid
``mem_rdata_i``      in     32        read data
``spi_sclk_o``       out    1         SPI clock, idle low (mode 0)
``spi_cs_no``        out    1         chip select, active low
``spi_sdio_o``       out    1         SDIO output value
``spi_sdio_oe_o``    out    1         1 while the master drives SDIO
``spi_sdio_i``       in     1         SDIO pad input, asynchronous
``reg_sel_o``        out    1         register master: a transfer is open (setup, access)
``reg_enable_o``     out    1         register master: access phase
``reg_write_o``      out    1         1 write, 0 read
``reg_addr_o``       out    12        block number in 11:8, register word address in 7:0
``reg_wdata_o``      out    32        write data
``reg_ready_i``      in     1         the access phase ends in this cycle
``reg_rdata_i``      in     32        read data, with ``reg_ready_i`` on a read
``reg_slverr_i``     in     1         with ``reg_ready_i``: the access failed
==================== ====== ========= ===================================================

Inside, the memory port is carried as ``mem_req_t`` ``{req, we, addr, wdata}`` and
``mem_rsp_t`` ``{gnt, rvalid, rdata}``, passed to every unit as the type parameters
``req_t`` and ``rsp_t``; the register master port likewise as ``reg_req_t`` and
``reg_rsp_t`` (:doc:`companions`, register port), driven by the command controller for
opcode 0x09 (:doc:`commands`, register master port). The register inputs are synchronous to
``clk_i``, as the memory port's are; a system without companions ties ``reg_ready_i`` high
and ``reg_slverr_i`` high, so every register access answers ``ST_REG_SLVERR``, or leaves
``reg_ready_i`` low and gets ``ST_REG_TIMEOUT``. All outputs except the SPI pins come from
registers or from a multiplexer of registers (the memory request through the arbiter).

Port timing
~~~~~~~~~~~

The timing constraints of ``cedar_daq`` clock ``clk_i`` with a period of 2500 ps and a clock
uncertainty of 50 ps, and give every other port delays against that clock (ps after the edge)
and a driving cell or a load:

=============== ================== ========= ========= ===================== =========================
group           ports              max delay min delay drive / load          reason
=============== ================== ========= ========= ===================== =========================
synchronous in  ``sample_i``,      1000      0         ``BUFx2_ASAP7_75t_R`` max: the board's
                ``mem_gnt_i``,                         (pin ``Y``)           deserializers, SRAM
                ``mem_rvalid_i``,                                            controller, register
                ``mem_rdata_i``,                                             slaves and pads take 40 %
                ``reg_ready_i``,                                             of the cycle; min: the
                ``reg_rdata_i``,                                             driving parts' minimum
                ``reg_slverr_i``                                             clock-to-output is not
                                                                             known
asynchronous in ``rst_ni``,        1000      0         ``BUFx2_ASAP7_75t_R`` false path: each enters
                ``doorbell_i``,                        (pin ``Y``)           only the first flop of a
                ``spi_sdio_i``                                               synchronizer wrapper
                                                                             (``rst_ni`` only the
                                                                             reset synchronizer's
                                                                             asynchronous clear)
outputs         every output       1000      0         10 fF                 max: the receivers and
                                                                             pads take 40 % of the
                                                                             cycle; min: minus the
                                                                             receivers' hold time,
                                                                             which is not known
=============== ================== ========= ========= ===================== =========================

So an output must be valid 2500 - 1000 - 50 = 1450 ps after the clock edge; an input arrives
by 1000 ps after it, which leaves its path to the first flop 1450 ps less that flop's setup
time; and an input may change right at the edge, so hold at the inputs is a real check: an
input's path to its first flop must outlast the clock's delay to that flop plus the flop's hold
time and the 50 ps uncertainty. The asynchronous inputs keep their delays, so every port is
constrained, but their false path takes them out of both checks. These are the constraints'
figures; ``make pnr`` is the target whose sign-off checks them (setup and hold slack at the WC
and BC corners, and a delay on every port).

Configuration struct
--------------------

=================== ============ ================================================== ==========
field               default      legal range                                        unit
=================== ============ ================================================== ==========
channels            16           1 .. 16                                            channels
sclk_div            100          even, 8 .. 65534 (SCLK = 400 MHz / sclk_div)        cycles
mailbox_base        0x000000     any; 16 words                                      word addr
reply_base          0x000010     any; 16 words                                      word addr
ctrl_base           0x000020     any; +0 producer index, +1 consumer index          word addr
ring_base           0x000400     multiple of 1024                                   word addr
ring_blocks         8            power of two, 1 .. 256                             blocks
staging_depth       256          128, 256, 512 or 1024                              records
merge_fifo_depth    8            4 or 8                                             records
presel_adc          0x80         any byte, distinct from the other two              byte
presel_clk          0x84         as above                                           byte
presel_dac          0x85         as above                                           byte
poll_interval       256          1 .. 65535                                         cycles
irq_pulse_cycles    16           1 .. 255                                           cycles
flush_timeout       0            0 (off) or 1 .. 2^32-1                             periods
long_pulse_limit    4096         2 .. 65535                                         samples
max_reads           4            1 .. 4                                             reads
=================== ============ ================================================== ==========

The memory areas must not overlap. Each unit checks the fields it uses at elaboration and
stops with ``$error`` on an illegal value.

The preselection bytes default to the reference thesis's preselection table (section 4.2,
control of the card): 0x80 for the first ADC, 0x84 for the clock manager, 0x85 for the first
DAC. cedar-daq addresses one ADC group, one clock manager and one offset DAC; every other
byte is refused.

Clocking and reset
------------------

There is one clock domain. ``rst_ni`` is asserted asynchronously and released through
``cedar_reset_sync`` (two flops, synchronous release); every unit sees the synchronized reset.
``doorbell_i`` and ``spi_sdio_i`` each pass through a ``cedar_sync`` (two flops,
``SYNC_STAGES`` = 2) at the top; the units see the synchronized signals. The sample bus and
the memory port are synchronous to ``clk_i``.

Strobe, phase and timestamp
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cedar_strobe_gen`` counts a phase 0, 1, 2, 3, 0, ... from reset release (the first cycle
after reset has phase 0). The strobe is high in phase 3. ``sample_strobe_o`` is the strobe
from a register. The *capture edge* of a sample period is the rising edge that ends a strobe
cycle; at that edge ``cedar_sample_capture`` registers all ``C`` channel words, and the
deserializers load their next word.

The timestamp counts sample periods. The set of samples captured at the ``n``-th capture edge
after reset release (``n`` = 0, 1, ...) has timestamp ``n``. ``timestamp_o`` holds the
timestamp of the next capture and steps by one at each capture edge, all 48 bits at once. It
is built without a 48-bit carry chain: the increment is prepared over the three cycles before
the strobe in 16-bit segments with registered carries, which is possible because it changes
only once every four cycles.

::

   clk_i           _|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_
   phase            0   1   2   3   0   1   2   3   0
   sample_strobe_o ____________|‾‾‾|___________|‾‾‾|____
   sample_i        ===== S(n) =====X===== S(n+1) ====X==
   capture edge                    ^               ^
   timestamp_o     ======= n ======X====== n+1 ====X==
   dp input slot                   0   1   2   3   0   (samples of S(n), timestamp n)

Slot schedule
~~~~~~~~~~~~~

Datapath ``d`` serves channels ``4d .. 4d+3``; slot ``s`` carries channel ``4d+s``. The
datapath input is a register that ``cedar_sample_capture`` loads at the capture edge with
slot 0 (taken straight from ``sample_i``) and at the three following edges with slots 1, 2
and 3 (taken from the capture register). So in the four cycles after a capture edge the
datapath sees slots 0, 1, 2, 3 of that sample set, one per cycle, every cycle, with the
set's timestamp and run flag. A slot whose channel is ``C`` or above is marked invalid and
produces nothing. There are ``ceil(C/4)`` datapaths.

The run flag
~~~~~~~~~~~~

``cedar_cmd_ctrl`` drives ``run``. ``cedar_sample_capture`` latches it at each capture edge,
and the latched value travels with every sample of that set: a *running period* is one whose
capture edge saw ``run`` high. Records are emitted only for samples of running periods
(see :doc:`datapath`). The capture unit reports each capture edge, with its timestamp and
latched run flag, to the command controller, which uses it to report when run and stop took
effect. The report is a one-cycle pulse in the cycle after the capture edge, the cycle in
which slot 0 of the set is on the datapath inputs.

Wrappers
--------

``cedar_sync #(WIDTH, STAGES, RESET_VALUE)``
   ``STAGES`` flops in series, reset to ``RESET_VALUE``. Output latency exactly ``STAGES``
   cycles. The only synchronizer flops in the design.

``cedar_reset_sync``
   ``rst_sync_no`` falls asynchronously with ``rst_ni`` and rises at the second rising edge of
   ``clk_i`` after ``rst_ni`` rises.

``cedar_ram_1r1w #(WIDTH, DEPTH)``
   One synchronous write port and one synchronous read port, read data one cycle after the
   read enable. A read of the address written in the same cycle returns the old contents.
   Arrays of at most 4,096 bits are flops; larger ones are built from ASAP7
   ``fakeregfile_128x64`` macros (128 x 64 bits, 1R1W), banked by depth, with the bank select
   registered so that the output multiplexer follows the macros. The repository carries a
   simulation model of the macro with its real port list, used only in the simulation file
   list; it starts with random contents (X on an unwritten word where the simulator has X).
   Contents are not reset; reset clears only the registered bank select. ``rd_data_o`` is
   undefined after a cycle without a read. An address at or above ``DEPTH`` is an assertion
   failure.
