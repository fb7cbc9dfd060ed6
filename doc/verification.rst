Targets and test plan
=====================

Targets
-------

The figures come from the requirements. Each names the make target that measures it.

==================================== ========================================== ===================
target                               figure                                     measured by
==================================== ========================================== ===================
sample rate                          16 channels at 100 MS/s, zero dropped      ``make test``
                                     samples                                    (top-level full-rate
                                                                                test, datapath
                                                                                throughput test)
filter and peak results              bit-exact with the C model, every record   ``make test``
C filter against SciPy lfilter       within ``8/k1 + 8/k2`` integer units       ``make test``
                                     (:doc:`datapath`)                          (SciPy cross-check)
peak resolution                      12 effective bits, 4 to 16000 codes        ``make test``
                                                                                (amplitude sweep)
block writer                         one word per cycle with grant always high; ``make test``
                                     order kept, no partial block exposed under
                                     random grant withholding
SCLK                                 clk / sclk_div, 4 MHz by default           ``make test``
                                                                                (SPI tests)
clock                                400 MHz on ASAP7, no negative setup or     ``make pnr``
                                     hold slack at WC and BC, delays on all     (not yet passed)
                                     ports
CI                                   lint, test, elab within 10 minutes; with   ``.ci/run``
                                     coverage, formal and mutants within 30
                                     minutes
==================================== ========================================== ===================

``make synth-timing`` gives an early view of the clock target: the layout flow's synthesis and
a setup check of its netlist at the slow corner, with an ideal clock and no wires. It is no
substitute for ``make pnr``.

Reference models
----------------

The C reference model (``model/``) is written from this specification alone: baseline
tracker, IIR sections and peak detector (per channel, sample by sample), block packer
(records and drop events in, blocks with headers and CRCs out), and command decoder (mailbox
image in, reply words, status and side effects out). The testbenches call it over DPI-C; a
small C driver runs the datapath model stand-alone, C selftests check the datapath and
block-packer models against worked examples, and the SciPy cross-check drives the datapath
model from Python.

Testbench parts
---------------

* SRAM model: withholds grant at random (probability and burst length per test), varies read
  latency, answers reads in order, records every committed write with its cycle, and checks the
  protocol (request fields stable while waiting, no unknown request).
* Payload-computer model: writes the mailbox by backdoor, rings the doorbell, waits for
  ``reply_irq_o``, checks the reply, watches the producer index, reads and checks each exposed
  block, writes the consumer index after a random delay.
* SPI part models: register files for the ADCs, clock manager and offset DAC, each answering
  its own preselection byte, checking bit count, chip-select framing and mode 0, driving SDIO
  only in the read data phase, and flagging contention or a frame to a byte with no device.
* Pulse source: DC baseline, pulse shapes of both polarities, noise, over-range codes,
  per-channel rates up to one pulse every few samples.

Directed corner cases
---------------------

* simultaneous pulses on all four channels of one datapath;
* a coefficient change in the middle of a pulse;
* a SPI read with the SDIO turnaround after the instruction byte;
* grant withheld until the staging buffer fills (whole-record drops, gap flag, header drop
  flag and count);
* ring full with a slow consumer;
* stream for N blocks and until stop; stop with a partial block (padded);
* unknown opcode, bad sync, length too long and wrong for the opcode, each followed by a good
  command;
* refused preselection byte (no pin activity), refused channel, refused run/stream;
* doorbell during execution and overrun;
* over-range codes 0 and 16383; long pulse;
* reset in operation; random initial state.

Coverage
--------

``make coverage`` builds every bench again with Verilator's line and branch points and the
cover properties (``build/cov/``), runs every sim test of the test lists that is not marked
``xfail`` (the py tests touch no RTL), merges the data of the tests that passed with
``verilator_coverage`` and reports, per RTL file of ``rtl/`` (the macro's simulation model in
``rtl/sim/`` and the benches left out) and for the design as a whole, the share of Verilator's
line points (statement blocks) and branch points (each arm of ``if``, ``case`` and ``?:``)
that some test reached. A point counts once however many instances or parameter sets carry it.
The target is 90 % of lines and 90 % of branches for the design; the target fails the run, so
does any failing test or cover point that is never hit.

Exclusions are listed, each with its reason, in ``tb/cov/exclusions.txt``: default arms of
state machines whose state is reset and only ever assigned named states, the opcode dispatch
default that validation makes unreachable, constant functions that run only at elaboration,
and one saturation that the block format bounds far below its width. Nothing is excluded
because no test reaches it: the uncovered points stay in the figures (``build/cov/uncovered.txt``
lists them, ``build/cov/annotate/`` marks them in the sources).

Cover points
------------

Each cover point is a ``cover property`` in a checker module of ``tb/cov/``, bound into every
instance of its unit, so unit benches and the top-level bench all count towards it. ``make
coverage`` fails when a point below is never hit over the test suite or has no checker, and when
a checker has a point not listed here. Rows of a group share the description.

======================================= ================================================== ====================
cover point                             hit when                                           benches
======================================= ================================================== ====================
``cov_op_echo``                         the reply header of each opcode with status OK is  cmd, top
``cov_op_stream``                       granted
``cov_op_spi``
``cov_op_coef``
``cov_op_run``
``cov_op_stop``
``cov_op_status``
``cov_op_chan_cfg``
``cov_op_reg``
``cov_st_err_opcode``                   a reply header with each error status is granted   cmd, top
``cov_st_err_sync``
``cov_st_err_length``
``cov_st_err_args``
``cov_st_refused_device``
``cov_st_refused_channel``
``cov_st_refused_busy``
``cov_st_reg_slverr``
``cov_st_reg_timeout``
``cov_echo_len_0``                      an echo reply with 0 and with 15 payload words     cmd, top
``cov_echo_len_15``
``cov_refused_spi_device``              a SPI command with a preselection byte of no       cmd, top
                                        device
``cov_refused_coef_channel``            a coefficient and a channel-configuration write to cmd, top
``cov_refused_chan_cfg_channel``        a channel at or above channels
``cov_refused_stream_running``          stream refused while running and while streaming;  cmd, top
``cov_refused_stream_streaming``        run refused while streaming
``cov_refused_run_streaming``
``cov_doorbell_overrun``                a doorbell edge while one is already held          cmd, top
``cov_cmd_reset_busy``                  reset while a command executes                     cmd, top
``cov_spi_read_adc``                    a read frame and a write frame started to each of  spi, cmd, top
``cov_spi_write_adc``                   the three parts
``cov_spi_read_clk``
``cov_spi_write_clk``
``cov_spi_read_dac``
``cov_spi_write_dac``
``cov_ts_carry_low``                    at a strobe: a carry out of timestamp bit 15, out  capture, top
``cov_ts_carry_mid``                    of bit 31, and the wrap of the 48-bit count
``cov_ts_wrap``
``cov_coef_switch_baseline``            a coefficient or configuration switch entering the dp, top
``cov_coef_switch_iir1``                baseline tracker, IIR section 1, IIR section 2
``cov_coef_switch_iir2``                and the peak detector
``cov_coef_switch_peak``
``cov_over_range_zero``                 a running sample at code 0 and at 16383; a record  dp, top
``cov_over_range_full_scale``           with the over-range flag
``cov_over_range_record``
``cov_long_pulse_record``               a record with the long-pulse flag                  dp, top
``cov_simultaneous_four_slots``         records of slots 0 to 3 of one datapath in one     dp, top
                                        sample period
``cov_dp_reset_running``                reset while a datapath takes running samples       dp, top
``cov_peak_idle_armed``                 each peak-detector transition: IDLE to ARMED,      dp, top
``cov_peak_armed_idle``                 ARMED to IDLE (record), ARMED to LONG (long-pulse
``cov_peak_armed_long``                 record), LONG to IDLE
``cov_peak_long_idle``
``cov_coef_switch_in_pulse_slot0``      a coefficient or configuration switch reaching the dp, top
``cov_coef_switch_in_pulse_slot1``      peak detector while that slot is ARMED (inside a
``cov_coef_switch_in_pulse_slot2``      pulse), on each slot
``cov_coef_switch_in_pulse_slot3``
``cov_drop_merge_fifo``                 a whole record dropped at a full merge FIFO and at writer, top
``cov_drop_staging``                    full staging
``cov_drop_run``                        a gap-flagged record accepted after two or more    writer, top
                                        drops
``cov_gap_fifo_full``                   the gap FIFO full                                  writer
``cov_drop_age``                        a record dropped for its age at the staging head;  writer, top
``cov_drop_age_carried``                a record accepted after aged ones, carrying their
                                        drop count
``cov_wr_close_full``                   a block closed full; padded by a stop (flush), by  writer, top
``cov_wr_stop_partial``                 the flush timeout, by the span limit
``cov_wr_flush_timeout``
``cov_wr_span_limit``
``cov_wr_close_no_fit``                 a block closed padded for a record that does not   writer_words
                                        fit in it
``cov_wr_stream_count``                 a stream that ends at its block count; an endless  writer, top
``cov_wr_stream_until_stop``            stream ended by stop
``cov_wr_ring_full_poll``               a consumer-index read answered while the ring is   writer, top
``cov_wr_ring_full_left``               full; the ring-full flag falling
``cov_wr_drop_flag``                    a block header written with the drop flag          writer, top
``cov_wr_reset_busy``                   reset while the writer is inside a block           writer, top
``cov_arb_conflict``                    masters 0 and 1 requesting in one cycle; a read    arbiter, writer, top
``cov_arb_read_limit``                  of either held back at the read limit; rvalid
``cov_arb_stray_rvalid``                with no read outstanding
``cov_top_grant_withheld_staging_full`` a memory request waiting for its grant while       top
                                        staging is full
``cov_top_reset_running``               reset at the pin during a run                      top
``cov_reg_read``                        a read and a write answered by a slave through     top
``cov_reg_write``                       the register decoder; a slave error; an access to
``cov_reg_slave_error``                 a block number beyond the decoder
``cov_reg_unmapped_block``
======================================= ================================================== ====================

Mutation testing
----------------

``make mutants`` checks that the tests find real faults. ``tests/mutants/mutants.tsv`` holds 30
deliberate one-line faults of the RTL, on lines drawn once at random across the units of
``cedar_daq`` (its synthesis list without the package), half of them in control logic (state
machines, handshakes, counters, flags): for each the file, line, old text, new text and the test
that must catch it. The table's header records the draw command, its seed and how the candidate
lines were listed, and which drawn lines were passed over and why. ``scripts/mutants.sh``
applies each fault to its own copy of the tree under ``build/mutants/`` (never to the tree
itself), checks that the old text is on its line, builds the named test's bench and runs that
test, four faults at a time, after the named tests have passed on an unchanged copy. A fault
counts as caught only when its test fails; a build error or a wall-clock time-out is not a
catch (the bench's own cycle watchdog is). A fault that survives gets a new test, or an
equivalence proof with ``eqy`` kept beside the table; at most two are waived, each with its
reason in the table.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``formal/<unit>/``. Each has a harness module
around the unit, an ``.sby`` file, and for most units a small wrapper that fixes the unit's
configuration. Yosys reads the unit through ``read_slang`` without its own assertions (its
concurrent SVA is for Verilator; the arbiter alone is read with ``FORMAL`` defined, which keeps
its one-expression assertions), then the harness with its ``assume`` and ``assert``
statements, each an immediate assertion of one expression. The harness drives every input
freely except where this specification constrains it (listed per harness below), assumes reset
in the first cycle only, so reset may come again at any time, and checks the unit mostly at its
ports, with its own bookkeeping (counts of grants, words and edges, models of the reads in
flight). Every proof is unbounded: ABC's PDR, or k-induction (``smtbmc`` with Boolector) where
helper invariants tie the unit's registers to the harness's counts. A task counts only with
SymbiYosys's status PASS; FAIL, UNKNOWN, ERROR, a time-out (15 minutes of wall-clock time per
task, against a hang) or a missing status fails the target, and so does a missing tool.

The 20 tasks take about 13 minutes of solver time; ``make formal`` runs up to four at a time
(``FORMAL_JOBS``). With the first 17 it took 9 minutes 20 seconds on this machine while other
jobs shared it; the command controller's tasks single and doorbell add 61 and 96 seconds of
solver time (measured on the shared machine under load); the command controller's five tasks
ran in 4 minutes, the record feed's two in under a minute.

Each proved property is also concurrent SVA in the unit, run in every simulation test; the
table names the assertion by its message.

================================ ============= ============================================= ====================== ============
property                         unit          SVA in the unit (message)                     harness                mode
================================ ============= ============================================= ====================== ============
SDIO output enable low for the   SPI master    SDIO driven after the instruction byte of a   ``spi_master``         PDR
whole read data phase, and                     read; SDIO driven in the read data phase;
outside frames                                 SDIO driven outside a frame
a frame is exactly 24 SCLK       SPI master    frame without exactly 24 SCLK periods; SCLK   ``spi_master``         PDR
periods inside one chip-select                 toggled with chip select high; SCLK high
assertion                                      outside a frame; more than 24 SCLK periods in
                                               one frame
a busy shadow bank never changes channel       shadow bank changed while a switch was in     ``channel_dp``         PDR
                                 datapath      flight                                        task switch_0..3
an active coefficient (every     baseline, IIR configuration, coefficient, threshold or      ``channel_dp``         PDR
stage) changes only as its       section, peak enable switched off a sample boundary         task switch_0..3
slot's apply marker enters the   detector
stage
as the marker leaves, every      channel       stages hold a mix of coefficient sets after a ``channel_dp``         PDR
stage holds the shadow set (no   datapath      switch                                        task mix_0..3
mix)
level and full/empty flags       staging FIFO  level does not follow the writes and pops     ``staging_fifo``       PDR
follow the records stored and                  taken; full flag (empty flag, head valid)
popped; a write while full and a               disagrees with occupancy; occupancy beyond
pop while empty change nothing                 capacity
no staging write while full      record merge  staging written while full                    ``record_merge``       PDR
the gap flag on exactly the      record merge  gap flag does not mark the first record after ``record_merge``       PDR
first record after drops                       drops
staging popped only while valid  record feed   staging popped while empty                    ``record_feed``        PDR
the gap FIFO popped exactly for  record feed   gap FIFO popped without its gap-flagged       ``record_feed``        PDR
a popped gap-flagged record; one               record; drop counted without a popped record
drop per record dropped
every record popped from staging record feed   a record popped from staging was lost or      ``record_feed``        PDR
is dropped and counted, handed                 counted twice                                 task count
to the writer, or held, once
every block write inside the     block writer  block write outside the current ring slot     ``block_writer``       k-induction,
current ring slot                                                                                                   depth 3
payload before the header, in    block writer  payload word beyond the block or after the    ``block_writer``       k-induction,
order; header words only after                 header; header word before the payload or                            depth 3
the last payload word                          written twice
producer index only after every  block writer  producer index written before the whole block ``block_writer``       k-induction,
payload and header word was                    was granted                                                          depth 3
granted
a block opens only on a free     block writer  block opened on a slot that is not free       ``block_writer``       k-induction,
slot                                                                                                                depth 3
exposure and interrupt follow    block writer  block exposed without a granted producer      ``block_writer``       k-induction,
the granted producer-index write               write; block interrupt without an exposure                           depth 3
a request and its fields stable  memory        master changed its request before the grant;  ``mem_arbiter``        PDR
until granted; no master switch  arbiter       master switched while its request waited for
while a request waits                          the grant
every read response to the       memory        read data routed to the wrong master          ``mem_arbiter``        PDR
master that issued the read      arbiter
outstanding reads never exceed   memory        more reads outstanding than MAX_READS; read   ``mem_arbiter``        PDR
the limit                        arbiter       presented at the read limit
a stray response is flagged (and memory        stray read data not reported; stray read data ``mem_arbiter``        PDR
passed to no master)             arbiter       passed to a master
reply payload words in order     command       reply payload written out of order            ``cmd_ctrl``           PDR
                                 controller                                                  task payload
the reply header after every     command       reply header before its payload               ``cmd_ctrl``           PDR
reply payload word               controller                                                  task header
the reply interrupt only after   command       reply interrupt without a header write        ``cmd_ctrl``           PDR
the header is granted            controller                                                  task irq
one command at a time: no        command       command fetched while another executes        ``cmd_ctrl``           PDR
mailbox fetch between a fetch    controller                                                  task single
and its reply header
every doorbell edge starts a     command       doorbell edge neither started, held nor       ``cmd_ctrl``           PDR
command, is the one edge held,   controller    counted as an overrun                         task doorbell
or is an overrun event
================================ ============= ============================================= ====================== ============

Parameters and constraints, per harness. The properties above do not depend on the sizes
chosen.

* ``spi_master``: ``sclk_div`` 8, the shortest the SDIO synchronizer allows (the division only
  stretches each SCLK level); a start only while not busy.
* ``channel_dp``: datapath 0 of four channels (every slot present); the capture schedule (from
  reset, slot 0 first, then one slot per cycle without a stop); bank writes for this datapath's
  channels, busy or not (the datapath refuses a write to a busy bank). One check of one slot per
  task: the slots are handled alike, and one slot per run keeps the others' data out of the
  proof.
* ``staging_fifo``: depth 128, the smallest allowed; the RAM macros are black boxes (their read
  data free), as occupancy does not depend on the data. Writes and pops free, even while full
  or empty.
* ``record_merge``: two datapaths, merge FIFOs of four; the datapaths' slot schedule and records
  only with a tick; gap counts popped only when one is queued; staging's full flag free.
* ``record_feed``: staging's head held until popped; the writer takes a word only when one is
  offered; at most five merge drops a cycle.
  Task count keeps records popped less records dropped here less records handed on (the
  second word of a two-word record taken at the port) in three bits and compares it with the
  records in the feed's output buffer, read through the wrapper.
* ``block_writer``: cedar_daq's writer settings with a two-block ring (the slot wraps), poll
  interval 2, interrupt pulse 3, flush timeout 5; the record source holds an offer until taken
  and gives lengths 1 and 2; read data only for a read in flight. A block is 1024 words, beyond
  any bounded search: the k-induction closes with helper invariants (asserted and proved with
  the properties) that tie the writer's word index, producer and consumer indices, ring check
  and interrupt counter to the harness's counts of granted words and exposed blocks.
* ``mem_arbiter``: three masters, read limit two (below the tag FIFO's four, so the hold-back
  acts); masters hold each request until granted. The unit's own one-expression assertions
  (``FORMAL`` defined) are proved with the harness's.
* ``cmd_ctrl``: one datapath (four channels), two reads in flight, a two-cycle reply pulse;
  read data only for a read in flight; everything else free. Tasks single and doorbell count
  doorbell edges in the harness and read the controller's held flag and overrun event (the
  event its overrun counter counts) through the wrapper: edges less fetches less overrun
  events, in two bits so one edge too many shows, equals the held flag.

Not proved formally:

* that the command controller returns to idle from every state within a bound B with every
  awaited response bounded. A harness counted the cycles out of idle against B with the
  environment answering within stated bounds: a grant within G = 2 cycles of a request's
  presentation, read data at least every L = 2 cycles while reads are in flight, the SPI
  master busy only in a frame the controller started and done within S = 208 cycles of the
  start (one frame at ``sclk_div`` 8, 50 half periods of 4 cycles, and 8 cycles for start and
  done), a bank busy at most and ``bank_applied`` within 32 cycles (``DP_LATENCY`` and two
  sample periods), a capture report every sample period carrying the run flag, the record
  merge empty again within 16 cycles, ``flush_done`` within 64 cycles of the request. B
  follows from the commands specification: each command takes the fetch (G + L), validation
  (1), its argument reads (at most G + L each), dispatch (1), its own waits, the reply start
  (1), G per reply word and the header, and the two-cycle interrupt; the longest is the SPI
  read, 4G + 2L + S + 8 = 228 cycles (stop 129, echo of 15 words 32G + 16L + 5 = 101,
  register read 86, coefficient 96, status 31), so B = 229. Neither PDR nor a bounded check
  closed: ABC's PDR had not converged after 15 minutes of wall-clock time (frame 230, 6
  minutes of its own time on the shared machine under load), and ABC's BMC (depth 250 asked)
  did not finish depth 231, about the first depth at which the counter could reach B, in 15
  minutes (with S = 16 and merge and flush bounds of 8 and 16, B = 102, it did not
  finish depth 104). A proof needs helper invariants that bound the counter by each state's
  elapsed-time budget (a ranking of the sequencer, with the argument reads' progress and each
  wait counter), for k-induction.
* the record merge's every-record-counted-once accounting (its SVA runs in simulation). A
  harness kept records in less records written to staging less records dropped in four bits
  against the records in the merge's FIFOs and output register. ABC's PDR proved it once (9
  minutes of wall-clock time on the shared machine under load), but the same harness after a
  whitespace-only reformatting of its wrapper did not converge within the 15-minute limit: a proof this sensitive is not in ``make formal``. The count holds
  only while the period queue's counts match the FIFOs' contents and the queue never
  overflows, which the design sizes from the drain rate (one record a cycle, one period
  completing every four cycles), not from any one register; a robust proof needs that written
  as helper invariants over the queue's live entries, for k-induction.
