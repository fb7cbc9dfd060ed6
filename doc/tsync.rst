Timestamp synchronizer (``cedar_tsync``)
=========================================

``cedar_tsync`` ties the chip's sample-period count to spacecraft time. It takes the spacecraft
time pulse (nominally one per second) on an asynchronous pin, latches the local time of each
active edge to within one clock cycle, checks the pulse against an expected period, locks to
it, replaces a missing pulse by a generated one, and keeps mission time {seconds, fraction}
that is readable and on an output in every cycle. Every pulse becomes one time-correlation
record in its own ring of 1024-word blocks. It is a companion block (:doc:`companions`): its
own top, reset synchronizer, register port, memory port and interrupt, usable without
``cedar_daq``.

Block diagram
-------------

::

   time_pulse_i ─► cedar_sync ─► edge select ─► glitch filter ──► run start, edge, glitch
   (async)         (2 flops)     (CTRL)         (W cycles)            │
                                                                      ▼
   sample_strobe_i ─► time base ─► local time {n, p} ───────────► edge timing
                       (n: 48-bit capture count, p: phase)        candidate, reference,
                                                                  period, deadline
                                                                      │ edge event, overdue
                                                                      ▼
   registers ── window, N, M ────────────────────────────────► validity and lock
   (EXPECTED, TOLERANCE, LOCK)                                 good / early / missing,
                                                               state machine ─► pulse event
                                                                      │
                         ┌────────────────────────────────────────────┤
                         ▼                                            ▼
   SECONDS_NEXT ─► mission time: seconds, fraction  ◄─ divider    record source ─► word stream
                   mission_time_o               2^(32+F) / period      │
                                                                       ▼
   reg_req_i / reg_rsp_o ◄──► registers          cedar_block_writer ─► mem_req_o, irq_o

============================ ==============================================================
unit                         role
============================ ==============================================================
``cedar_tsync``              top: reset synchronizer, units, block writer, interrupt
``cedar_tsync_filter``       synchronizer of the pin, active-edge select, glitch filter
``cedar_tsync_timebase``     local time {n, p} by the timestamp rule
``cedar_tsync_edge_timing``  candidate local time, reference, measured period, deadline of
                             the window, expected time of the next pulse
``cedar_tsync_lock``         classification (good, early, missing, first), lock state
                             machine, pulse events
``cedar_tsync_mission_time`` seconds and fraction
``cedar_tsync_divider``      sequential divider: the fraction step from the measured period
``cedar_tsync_record``       local time of the pulse, last-pulse set, time-correlation
                             record, drops, flush
``cedar_tsync_regs``         register map, counters
``cedar_block_writer``       blocks, ring, exposure, block interrupt (shared,
                             :doc:`companions`)
============================ ==============================================================

Ports
-----

``cedar_tsync #(CFG, req_t, rsp_t, reg_req_t, reg_rsp_t)``.

==================== ====== =============== ================================================
port                 dir    width           meaning
==================== ====== =============== ================================================
``clk_i``            in     1               400 MHz core clock
``rst_ni``           in     1               asynchronous active-low reset
``time_pulse_i``     in     1               spacecraft time pulse, asynchronous
``sample_strobe_i``  in     1               high one cycle in four (``cedar_daq``'s
                                            ``sample_strobe_o``)
``reg_req_i``        in     reg_req_t       register port (:doc:`companions`)
``reg_rsp_o``        out    reg_rsp_t
``mem_req_o``        out    req_t           memory master (:doc:`records`, memory port)
``mem_rsp_i``        in     rsp_t
``irq_o``            out    1               pulse of ``irq_pulse_cycles``: a block was
                                            exposed, or (``CTRL.pulse_irq``) a pulse event
``mission_time_o``   out    mission_time_t  {seconds 63:32, fraction 31:0}, every cycle
==================== ====== =============== ================================================

``time_pulse_i`` enters only the first flop of a ``cedar_sync``. All outputs come from
registers (``irq_o`` from the OR of two registered pulses, registered again).

Port timing. The timing constraints of ``cedar_tsync`` give its ports the figures of
``cedar_daq``'s (:doc:`overview`, port timing): a 2500 ps clock with 50 ps of uncertainty and,
per port group, delays in ps after the clock edge and a driving cell or a load:

=============== ====================================== ========= ========= =====================
group           ports                                  max delay min delay drive / load
=============== ====================================== ========= ========= =====================
synchronous in  ``sample_strobe_i``, ``reg_req_i``,    1000      0         ``BUFx2_ASAP7_75t_R``
                ``mem_rsp_i``
asynchronous in ``rst_ni``, ``time_pulse_i``           1000      0         ``BUFx2_ASAP7_75t_R``
outputs         ``reg_rsp_o``, ``mem_req_o``,          1000      0         10 fF
                ``irq_o``, ``mission_time_o``
=============== ====================================== ========= ========= =====================

The maximum delays leave 40 % of the cycle to the strobe source, the SRAM controller, the
register master and the pads; the minimum delays are 0 because the driving parts' minimum
clock-to-output and the receivers' hold time are not known. The asynchronous inputs have a
false path: ``rst_ni`` enters only the reset synchronizer's asynchronous clear,
``time_pulse_i`` only the first flop of its synchronizer wrapper. So an output must be valid
1450 ps after the edge, and hold at the inputs is a real check. These are the constraints'
figures; ``make pnr`` is the target whose sign-off checks them, and it lays out ``cedar_daq``
only, so for this block they are not yet checked.

Configuration struct
--------------------

``CFG`` is of type ``cedar_tsync_pkg::tsync_cfg_t`` (default ``TSYNC_CFG_DEFAULT``). The
package also holds the register addresses, the record layout, flag bits and the states.

=================== ============ ================================================== ==========
field               default      legal range                                        unit
=================== ============ ================================================== ==========
ctrl_base           0x000070     any; +0 producer index, +1 consumer index          word addr
ring_base           0x010000     multiple of 1024                                   word addr
ring_blocks         4            power of two, 1 .. 256                             blocks
poll_interval       256          1 .. 65535                                         cycles
irq_pulse_cycles    16           1 .. 255                                           cycles
flush_timeout       0            0 (off) or 1 .. 2^32-1                             periods
filter_width        40           1 .. 65535 (reset value of FILTER_WIDTH)           cycles
expected_period     400000000    2^(F+1) .. 2^32 - 2^24 (reset value of EXPECTED)   cycles
tolerance           400000       below 2^24 and below 2^(F-1) (reset value of       cycles
                                 TOLERANCE)
lock_count          4            1 .. 255 (reset value of LOCK.N)                   pulses
loss_count          8            1 .. 255 (reset value of LOCK.M)                   pulses
fraction_sub_bits   26           8 .. 26: ``F``, accumulator bits below the         bits
                                 fraction (mission time, fraction)
=================== ============ ================================================== ==========

``F`` sets the shortest legal period, ``2^(F+1)`` cycles: 26 for flight (0.34 s at
400 MHz), smaller in benches that run short periods. The default areas do not overlap ``cedar_daq``'s or ``cedar_wave``'s defaults. The top checks
every field at elaboration and stops with ``$error`` on an illegal value.

Local time and the timestamp rule
---------------------------------

The block keeps its own *local time* {``n``, ``p``}, by the timestamp rule of
:doc:`companions`:

* ``n`` (48 bits, wrapping) counts capture edges of ``sample_strobe_i`` since reset release:
  it is the timestamp of the next capture, ``cedar_daq``'s ``timestamp_o``. It steps by one
  at each capture edge, all 48 bits at once, from a successor prepared in two 24-bit halves in
  the two cycles after the previous capture edge.
* ``p`` (2 bits) counts cycles since the last capture edge: 0 in the first cycle after reset
  release and in the cycle after each capture edge, 3 in a strobe cycle. With ``cedar_daq``'s
  strobe it equals ``cedar_daq``'s phase.

Read as one 50-bit number, {``n``, ``p``} = ``4n + p`` is the count of cycles since reset
release (cycle 0 is the first cycle in which the block's internal reset is released), because
the strobe is high exactly one cycle in four from the fourth cycle on (asserted). Every local
time below is such a 50-bit cycle count; the arithmetic on it (the latency correction, the
expected time of a generated pulse) is done in segments of at most 32 bits with registered
carries.

Synchronizer, glitch filter and the latency correction
-------------------------------------------------------

``time_pulse_i`` passes ``cedar_sync`` (``SYNC_STAGES`` = 2 flops). The synchronized level
is inverted when ``CTRL.falling`` is set, so the active edge is always a rise of ``x``, the
edge-selected level. The glitch filter holds a filtered level ``f`` (0 after reset) and a run
counter: in every cycle with ``x != f`` the counter counts, and when ``x`` has differed from
``f`` for ``W`` cycles in a row (``W`` = ``FILTER_WIDTH``) ``f`` takes ``x``. A run that ends
before ``W`` cycles is a *glitch*: counted (either level), and ``f`` stays. A rise of ``f`` is
the filter's active edge.

Latency. Let the pin change during cycle ``c`` and the first synchronizer flop take the new
level at the rising edge that ends cycle ``c``. Then:

============= ======================================================================
cycle         event
============= ======================================================================
``c``         pin changes
``c + 2``     synchronizer output, ``x``, shows the new level: the *run start*; the
              edge timing latches the local time of this cycle, ``R``
``c + 1 + W`` the filter counts its ``W``-th cycle of the run (``c + 2`` for ``W`` = 1)
``c + 2 + W`` filtered level ``f`` high, edge event to the edge timing
``c + 3 + W`` edge event held with its period (``R`` minus the reference),
              classified
``c + 4 + W`` *pulse event*: class, lock state, reference, seconds and fraction,
              record capture
============= ======================================================================

So the latency from the pin to the filter output is ``SYNC_STAGES + W`` cycles, and to the
pulse event ``W + 4`` cycles. The *local time of the pulse* is ``E = R - SYNC_STAGES``, the
local time of cycle ``c``: the cycle in which the pin changed. If the first flop misses the
new level at the end of cycle ``c`` (the edge falls inside its setup window, or it goes
metastable and resolves to the old level), it takes it one edge later and ``E`` is ``c + 1``.
So the start of cycle ``E`` lies within one clock cycle of the true edge, for an edge at any
offset. The filter width cancels out: ``R`` is latched at the run start, not when the filter
confirms.

Settings. A new ``FILTER_WIDTH`` is used from the cycle after its write (a run in progress
completes when its count reaches the new ``W``, at once if already past it). A change of
``CTRL.falling`` restarts the filter: ``f`` takes the new ``x`` and the counter clears, so the
change itself is never an edge.

Validity window
---------------

The *reference* ``R_ref`` is the run-start time of the last accepted or generated pulse (none
after reset). A candidate's *period* is ``R - R_ref`` in cycles (32 bits; both ends carry the
same latency, so it is the period of the true edges to within one cycle). The *window in use*
{``expected``, ``lo`` = ``expected - tolerance``, ``hi`` = ``expected + tolerance``} is taken
from ``EXPECTED`` and ``TOLERANCE`` at every change of the reference (the pulse event that
makes it), so a window never mixes old and new settings.

=============== ========================================================================
class           condition and action
=============== ========================================================================
first           a pulse in state ``SEARCH``: taken as the reference without a window;
                period reported as ``R - R_ref`` if a reference existed, else 0
good            ``lo <= period <= hi``: taken as the reference; the divider starts
early           ``period < lo``: flagged, counted, recorded; the reference, seconds and
                fraction do not change
missing         no run start inside the window: at the deadline a *generated pulse*
                with ``R = R_ref + expected`` (the expected time, exact in cycles) is
                taken as the reference, flagged, counted, recorded
=============== ========================================================================

*Deadline.* With a reference, the window closes after cycle ``R_ref + hi``: a run that starts
in that cycle or before is in the window. From the next cycle the block is *overdue*. A
missing pulse is declared in the first overdue cycle in which no in-window run is in progress
and no in-window edge event waits: a run that started in the window and is still being
filtered, or is confirmed and waits for its class, is decided first (a glitch that ends the
run lets the missing pulse be declared in the cycle in which ``x`` is back at ``f``). Without
waiting, the generated pulse's event is in cycle ``R_ref + hi + 2``; its local time
``E = R_ref + expected - 2`` is the expected time, ``tolerance`` cycles earlier. A run that
starts after the window is decided after the generated pulse, against the new reference (it is
then early). Generated pulses continue every ``expected`` cycles while pulses stay missing, in
every state with a reference.

An edge event waits for its class for one cycle, or a few more when it waits across a change
of the reference (its period is then recomputed from the new one). An edge confirmed while the
previous one still waits is *lost*: counted in ``CNT_GLITCH``, not classified. The filter's
edges are at least ``2W`` cycles apart, so only a very short ``W`` with a pin toggling at the
deadline can lose one.

Lock state machine
------------------

::

                first                   good, good run >= N
   ┌────────┐ ─────────────► ┌────────┐ ─────────────────────► ┌────────┐ ◄──┐ good,
   │ SEARCH │                │ TRACK  │                        │ LOCKED │ ───┘ early
   └────────┘ ◄───────────── └────────┘                        └────────┘
    ▲  ▲   ▲   missing,       │     ▲                       missing, │    ▲
    │  │   │   misses >= M    └─────┘ good (good run < N),  misses   │    │ good
    │  │   │                          early, missing        < M      ▼    │
    │  │   │                          (misses < M)             ┌──────────┐ ◄──┐ early, missing
    │  │   └─── missing, misses >= M (LOCKED with M = 1, ───── │ HOLDOVER │ ───┘ (misses < M)
    │  │        HOLDOVER)                                      └──────────┘
    │  └─ missing (SEARCH stays; holdover continues)
    └──── CMD.resync, from any state

======== ================= ======================================================
state    event             next state
======== ================= ======================================================
SEARCH   first             TRACK
SEARCH   missing           SEARCH (a reference exists: holdover continues)
TRACK    good              LOCKED if good run >= N after the pulse, else TRACK
TRACK    early             TRACK
TRACK    missing           SEARCH if misses >= M after the pulse, else TRACK
LOCKED   good, early       LOCKED
LOCKED   missing           SEARCH if misses >= M after the pulse (M = 1), else
                           HOLDOVER
HOLDOVER good              LOCKED
HOLDOVER early             HOLDOVER
HOLDOVER missing           SEARCH if misses >= M after the pulse, else HOLDOVER
any      CMD.resync        SEARCH
======== ================= ======================================================

*Good run* and *misses* count pulses in a row (8 bits, saturating at 255), updated at each
pulse event before the state's condition is read:

=========== ==================== ====================
class       good run             misses
=========== ==================== ====================
first       0                    0
good        + 1                  0
early       0                    unchanged
missing     0                    + 1
resync      0                    0
=========== ==================== ====================

The conditions read "at least", so a lower ``N`` or ``M`` written while a run is counted takes
effect at the next pulse. In ``SEARCH`` every real pulse is *first*, so after a phase jump of
the time pulse, or a resync, the next pulse becomes the reference. The state changes only at a
pulse event or at a resync. A resync takes effect at the end of the first cycle, from the one
after the ``CMD`` write's access cycle, in which no pulse is being decided (decisions are at
least two cycles apart). ``STATUS.locked`` is high in ``LOCKED`` and ``HOLDOVER``;
``STATUS.holdover`` is high while the last pulse that was not early was a generated one.
``N`` and ``M`` are read from ``LOCK`` at each pulse event.

Mission time: seconds
---------------------

Flight software writes ``SECONDS_NEXT`` with the seconds value of the next pulse. A write
sets *load pending*. At the next pulse event that is not early, the seconds count takes the
written value if load was pending (flag *loaded*, pending cleared), else it increments by one
(32 bits, wrapping; *loaded* clear). A write in the cycle of a pulse event applies to the next
pulse. Early pulses leave the seconds unchanged.

Mission time: fraction
----------------------

The fraction is a 32-bit fraction of a second. It comes from an accumulator ``A`` of
``34 + F`` bits in units of ``2^-(32+F)`` s (2 integer bits, the 32 fraction bits, ``F`` bits
below them; 60 bits for ``F`` = 26), advanced every cycle by the *step* ``S``, a 32-bit value:
``S = floor(2^(32+F) / P)``, ``P`` the measured period of the last good pulse in cycles. For
``F`` = 26 at 400,000,000 cycles per second ``S`` is about 7.2·10^8, and the fraction falls
short of one second after ``P`` cycles by less than ``P · 2^-(32+F)`` s, under one cycle's
worth.

* Stepping. ``A`` is kept as a low half (32 bits) and a high half (``F + 2`` bits). Each cycle the
  low half adds ``S`` and the high half adds the carry, which is found in the same cycle by
  comparing the low half with ``2^32 - S`` (a register set with ``S``): both halves step in
  the same cycle, with no carry chain longer than 32 bits. ``A`` stops at 3 s (it never
  wraps).
* Display. The fraction is ``A[31+F:F]`` while ``A`` is below one second and ``0xFFFFFFFF``
  once it has reached one second: it never passes 1.
* Pulse that arrives before the fraction reaches 1 (a good or first pulse, or a generated
  pulse when ``A`` is below one second): ``A`` restarts at 0. Mission time jumps forward from
  {``s``, ``x``} to {``s'``, 0}.
* Pulse that arrives after the fraction has reached 1. A real (good or first) pulse:
  ``A`` restarts at 0; the fraction was held at ``0xFFFFFFFF`` since it reached 1, so mission
  time stands still for at most the lateness and then steps to {``s'``, 0}. A generated pulse:
  ``A`` becomes ``A + S - 1 s``, keeping the time that has run since the expected time
  (the generated pulse's event is about ``tolerance`` cycles after the expected time).
* Hence mission time never goes backwards, except at a pulse that loads a seconds value below
  the previous seconds plus one (a time set by flight software), or at the wrap of the seconds
  count from 2^32 - 1 to 0.
* After reset mission time starts at {0, 0} and runs; without a pulse it holds at
  {0, ``0xFFFFFFFF``} from one second on, and the first pulse (class first) makes it {1, 0},
  or {``SECONDS_NEXT``, 0} if written.
* Before the first good pulse ``S`` is ``floor(2^(32+F) / CFG.expected_period)``; after a generated
  pulse it is kept (holdover at the last measured rate).

Mission time at the pulse event ``P``: the seconds count and ``A`` hold their new values from
``P + 1`` (``A`` = 0, or the carried value), ``mission_time_o`` shows them from ``P + 2``. For
a real pulse that is ``W + 6`` cycles after the pin edge: mission time lags the true edge by
that fixed latency, which flight software can subtract; the time-correlation record carries
the exact local time.

*Divider.* At a good pulse's event the divider loads the period (cycle ``P``), runs 32
restoring iterations, one quotient bit per cycle (``P + 1`` .. ``P + 32``; each a 33-bit
subtract and select), and in ``P + 33`` loads ``S`` and ``2^32 - S``; the new step is added
from ``P + 34`` on. The dividend is ``2^(32+F)``; since ``P > 2^F`` (``lo`` is above
``2^(F+1) - 2^(F-1)``) the quotient fits 32 bits and the partial remainder starts at ``2^F``. The
next good pulse is at least ``lo`` cycles later, so the divider is always idle when it starts.

Time-correlation record
-----------------------

One record of 4 words per pulse event (every class), offered to the block writer with
``rec_len`` 4, ``rec_ts`` = ``n`` of the pulse's local time ``E`` and ``rec_drops`` the
records dropped since the last one that was offered (16 bits, saturating). Block type
``BLOCK_TYPE_TSYNC``.

====== ======= ==============================================================
word   bits    field
====== ======= ==============================================================
0      31:0    seconds after the pulse (early: the current seconds)
1      31:0    ``n[31:0]`` of the pulse's local time ``E``
2      31:24   flags (below)
2      21:20   lock state after the pulse (0 SEARCH, 1 TRACK, 2 LOCKED, 3 HOLDOVER)
2      17:16   ``p`` of ``E``
2      15:0    ``n[47:32]`` of ``E``
3      31:0    period in cycles: ``R - R_ref`` (good, early, first with a reference),
               ``expected`` (generated), 0 (first after reset)
====== ======= ==============================================================

Other bits are zero. Flags: bit 0 good, 1 early, 2 generated, 3 first, 4 seconds loaded,
5 locked (after the pulse), 6 holdover (after the pulse), 7 gap (records dropped before this
one). The record source holds one record. The local time ``E = R - 2`` is computed in two
cycles (low 32 bits with borrow, then the high 18), and the record is offered from ``P + 2``;
a pulse event while the previous record is still being offered drops the new record (counted,
flagged on the next). The last-pulse registers take every record, dropped or not. ``rec_ts``
values never decrease: a generated pulse's ``E`` is later than every earlier pulse's.

Records reach memory when a block closes: full (254 records), ``flush_timeout``, the span
limit, or ``CMD.flush``. ``irq_o`` pulses for ``irq_pulse_cycles`` at each block exposure, and
at each pulse event when ``CTRL.pulse_irq`` is set (the last-pulse registers are then valid).

*Flush.* The record source passes the flush to the writer once no record is in flight, and
from then until the writer's ``flush_done_o`` it offers no record, so the flush closes only the
block open at its request and ends however long that block takes to write. A pulse event
meanwhile is taken into the one-record buffer (or dropped if it is occupied, as above) and
offered after ``flush_done_o``; it starts the next block.

=========== ==============================================================================
cycle       flush
=========== ==============================================================================
``A``       access cycle of the ``CMD`` write with bit 0 set
``A + 1``   request at the record source; ``STATUS`` bit 7 high
``C``       first cycle from ``A + 1`` with no record in flight (no pulse event in ``C``
            or ``C - 1``, the buffer empty) and no earlier flush in progress
``C + 1``   flush passed to the writer; no record offered from here
``D``       the writer idle again: the cycle of the exposure of the block it was writing
            (``block_exposed_o``), or ``C + 2`` if it was writing none (nothing exposed)
``D + 1``   ``flush_done_o``; ``STATUS`` bit 7 high for the last time
``D + 2``   a record taken into the buffer meanwhile is offered
=========== ==============================================================================

``STATUS`` bit 7 (flush pending) is thus high from the cycle after the ``CMD.flush`` write
until the writer's ``flush_done_o``, so the ``STATUS`` read that follows the write sees it. A
``CMD.flush`` written while a flush waits for ``C`` joins it; one written from ``C`` on, while
the flush is in progress, is held (bit 7 stays high) and passed on after that flush is done,
once no record is in flight: it closes the block that holds the records taken meanwhile, or
exposes nothing if there were none.

Register map
------------

Word addresses of the register port; RO read only, RW read and write, W write (reads 0).
Values outside a register's legal range answer with ``slverr`` and change nothing. The block
answers every access in its first access cycle.
A read returns the values of its setup cycle. After a pulse event in cycle ``P``, ``STATUS``
3:0, 23:16 and 31:24 show it from ``P``, ``STATUS`` 15:8 and 0x09 .. 0x0C from ``P + 2``.

======= ================ ==== ==================================================================
address name             type contents
======= ================ ==== ==================================================================
0x00    ID               RO   ``BLOCK_ID_MAGIC`` 31:16, ``BLOCK_TYPE_TSYNC`` 15:8, version 7:0
0x01    CTRL             RW   bit 0 ``falling`` (active edge: 0 rising, 1 falling), bit 1
                              ``pulse_irq``; other bits ignored, read 0
0x02    CMD              W    bit 0 ``flush``, bit 1 ``resync``
0x03    FILTER_WIDTH     RW   15:0 ``W``, 1 .. 65535 cycles; bits 31:16 must be 0
0x04    EXPECTED         RW   expected period, 2^(F+1) .. 2^32 - 2^24 cycles
0x05    TOLERANCE        RW   cycles, below 2^24 and below 2^(F-1)
0x06    LOCK             RW   7:0 ``N`` (1 .. 255), 15:8 ``M`` (1 .. 255); bits 31:16 ignored
0x07    SECONDS_NEXT     RW   seconds of the next pulse; a write sets load pending
0x08    STATUS           RO   1:0 state, 2 locked, 3 holdover, 4 load pending, 5 reference
                              valid, 6 ring full, 7 flush pending, 15:8 last pulse's flags,
                              23:16 good run, 31:24 misses
0x09    PULSE_LT_LO      RO   ``n[31:0]`` of the last pulse's ``E``; a read latches 0x0A..0x0C
0x0A    PULSE_LT_HI      RO   17:16 ``p``, 15:0 ``n[47:32]`` (latched)
0x0B    PULSE_PERIOD     RO   record word 3 of the last pulse (latched)
0x0C    PULSE_SECONDS    RO   record word 0 of the last pulse (latched)
0x0D    MT_SECONDS       RO   the seconds of ``mission_time_o`` in the read's setup cycle; the
                              read latches its fraction of that cycle
0x0E    MT_FRACTION      RO   fraction latched by the last read of 0x0D
0x0F    STEP             RO   fraction step ``S`` in use
0x10    CNT_GOOD         RO   good pulses
0x11    CNT_EARLY        RO   early pulses
0x12    CNT_MISSING      RO   generated pulses
0x13    CNT_GLITCH       RO   glitch-filter runs shorter than ``W`` (either level), and lost
                              edges (below)
0x14    CNT_DROPPED      RO   records dropped
0x15    CNT_BLOCKS       RO   blocks exposed
======= ================ ==== ==================================================================

Counters are 32 bits and saturate. ``CTRL``, ``FILTER_WIDTH`` take effect in the cycle after
the write; ``EXPECTED`` and ``TOLERANCE`` at the next change of the reference; ``LOCK`` at the
next pulse event; ``SECONDS_NEXT`` at the next pulse that is not early. Reset values:
``CTRL`` 0, ``FILTER_WIDTH``, ``EXPECTED``, ``TOLERANCE``, ``LOCK`` from ``CFG``,
``SECONDS_NEXT`` 0 (not pending).

Targets
-------

* The pulse's local time within one clock cycle of the true edge, for edges at random offsets
  within the cycle.
* Classes, lock state, holdover flag, seconds and records exactly as above under good, missing,
  early, late and glitching pulses, against a model written from this chapter.
* Mission time never goes backwards outside a time set or the wrap of the seconds count from
  2^32 - 1 to 0 (asserted on ``mission_time_o``).
