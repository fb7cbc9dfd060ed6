Coincidence trigger (``cedar_coinc``)
=====================================

``cedar_coinc`` finds coincidences of hits across channels and triggers on them. Each channel
has a leading-edge discriminator on its raw sample and a hit gate; four trigger terms count
the gated channels of a require mask against a minimum multiplicity, blocked by a veto mask.
A term that becomes true drives ``trigger_o`` (for ``cedar_wave``'s ``trigger_i`` or a pin)
at a fixed latency and writes one coincidence record to memory. Per-channel hit and per-term
trigger counters are latched together at the end of each rate gate. It is a companion block
(:doc:`companions`): its own top, reset synchronizer, register port, memory port and
interrupt, usable without ``cedar_daq``.

Block diagram
-------------

::

   sample_strobe_i, sample_i
        │
        ▼
   capture ──► discriminators ──► hit gates ──► terms (x4) ─────────► prescalers (x4)
   (stage 0)   (stage 1, x16)     (stage 2)     popcount, veto        rising edge,
   timestamp                                    (stage 3)             one in N (stage 4)
        │                                                                │
        │            active settings (loaded at each rate-gate start)    ▼
   registers ◄──────────────────────────────────────────────── stage 5: trigger_o,
   shadows, rate-gate timer, read mux         rate counters ◄── trigger_term_o,
        ▲                                     (hits, triggers)  record FIFO ─► record words
        │ reg_req_i / reg_rsp_o                                                │
                                             cedar_block_writer ◄── word stream ┘
                                             │ mem_req_o, mem_rsp_i, irq_o

=========================== ==============================================================
unit                        role
=========================== ==============================================================
``cedar_coinc``             top: reset synchronizer, units, block writer
``cedar_coinc_capture``     capture register of the sample bus, 48-bit timestamp, period
                            token
``cedar_coinc_regs``        register map, shadow settings, rate-gate timer, active
                            settings
``cedar_coinc_disc``        per-channel leading-edge discriminator with hysteresis
``cedar_coinc_gates``       per-channel hit gate of ``G`` sample periods
``cedar_coinc_popcount``    16-input population count, two stages
``cedar_coinc_terms``       four terms: multiplicity, veto, enable, rising edge
``cedar_coinc_prescale``    one-in-``N`` prescaler of one term
``cedar_coinc_rate``        working and latched counters, live counters
``cedar_coinc_record``      ``trigger_o``, record FIFO, drop accounting, word stream
``cedar_ram_1r1w``          RAM wrapper (shared): the record FIFO
``cedar_block_writer``      blocks, ring, exposure, interrupt (shared, :doc:`companions`)
=========================== ==============================================================

Ports
-----

``cedar_coinc #(CFG, req_t, rsp_t, reg_req_t, reg_rsp_t)``; ``C`` below is ``CFG.channels``.

==================== ====== ========= ===================================================
port                 dir    width     meaning
==================== ====== ========= ===================================================
``clk_i``            in     1         400 MHz core clock
``rst_ni``           in     1         asynchronous active-low reset
``sample_strobe_i``  in     1         high one cycle in four (``cedar_daq``'s
                                      ``sample_strobe_o``)
``sample_i``         in     14·C      channel ``c`` in bits ``14c+13 .. 14c``
``reg_req_i``        in     reg_req_t register port (:doc:`companions`)
``reg_rsp_o``        out    reg_rsp_t
``mem_req_o``        out    req_t     memory master (:doc:`records`, memory port)
``mem_rsp_i``        in     rsp_t
``irq_o``            out    1         pulse of ``irq_pulse_cycles``: a block was exposed
``trigger_o``        out    1         one strobe period wide per triggering period
``trigger_term_o``   out    2         with ``trigger_o``: lowest-numbered term that
                                      triggered; 0 while ``trigger_o`` is low
==================== ====== ========= ===================================================

``sample_strobe_i`` and ``sample_i`` are synchronous to ``clk_i``; the strobe is high one
cycle in four (an assertion checks that strobes are at least four cycles apart). All outputs
come from registers.

Port timing. The timing constraints of ``cedar_coinc`` give its ports the figures of
``cedar_daq``'s (:doc:`overview`, port timing): a 2500 ps clock with 50 ps of uncertainty and,
per port group, delays in ps after the clock edge and a driving cell or a load:

=============== ====================================== ========= ========= =====================
group           ports                                  max delay min delay drive / load
=============== ====================================== ========= ========= =====================
synchronous in  ``sample_strobe_i``, ``sample_i``,     1000      0         ``BUFx2_ASAP7_75t_R``
                ``reg_req_i``, ``mem_rsp_i``
asynchronous in ``rst_ni``                             1000      0         ``BUFx2_ASAP7_75t_R``
outputs         ``reg_rsp_o``, ``mem_req_o``,          1000      0         10 fF
                ``irq_o``, ``trigger_o``,
                ``trigger_term_o``
=============== ====================================== ========= ========= =====================

The maximum delays leave 40 % of the cycle to the board's deserializers, the SRAM controller,
the register master and the pads; the minimum delays are 0 because the driving parts' minimum
clock-to-output and the receivers' hold time are not known. ``rst_ni`` enters only the reset
synchronizer's asynchronous clear and has a false path. So an output must be valid 1450 ps
after the edge, and hold at the inputs is a real check. These are the constraints' figures;
``make pnr`` is the target whose sign-off checks them, and it lays out ``cedar_daq`` only, so
for this block they are not yet checked.

Configuration struct
--------------------

``CFG`` is of type ``cedar_coinc_pkg::coinc_cfg_t`` (default ``COINC_CFG_DEFAULT``). The
package also holds the register addresses, the record layout and the settings types.

=================== ============ ================================================== ==========
field               default      legal range                                        unit
=================== ============ ================================================== ==========
channels            16           1 .. 16                                            channels
ctrl_base           0x000040     any; +0 producer index, +1 consumer index          word addr
ring_base           0x008000     multiple of 1024                                   word addr
ring_blocks         8            power of two, 1 .. 256                             blocks
poll_interval       256          1 .. 65535                                         cycles
irq_pulse_cycles    16           1 .. 255                                           cycles
flush_timeout       0            0 (off) or 1 .. 2^32-1                             periods
fifo_depth          16           8, 16 or 32                                        records
=================== ============ ================================================== ==========

The control area and the ring must not overlap each other or any other block's areas.
``fifo_depth`` is the record FIFO between the trigger stage and the block writer (flops on
``cedar_ram_1r1w``: at most 32 x 104 bits); two more records sit in its output registers.

Pipeline and latency
--------------------

Everything runs once per sample period. Cycles are counted from the *capture edge* ``E`` of
a sample set (the rising edge that ends a cycle with ``sample_strobe_i`` high); cycle ``k``
is the ``k``-th cycle after ``E`` (cycle 1 begins at ``E``). Each stage registers its result
at the end of its cycle and updates its state only then, once per period.

===== ============================================================================================
cycle stage
===== ============================================================================================
0     capture: at ``E`` the bus is registered (as ``cedar_sample_capture``), with timestamp
      ``n`` by the timestamp rule (:doc:`companions`) and the rate-gate start flag; if this
      period starts a rate gate the active settings are loaded from the registers at ``E``
1     discriminators on the captured raw samples: ``hit[c]``
2     hit gates: ``gated[c]``
3     per term: population counts of ``gated & require`` in four 4-bit groups; any
      ``gated & veto``
4     per term: sum of the groups, condition, rising edge (*fired*), prescale (*triggered*)
5     ``trigger_o`` and ``trigger_term_o`` registered; record pushed into the FIFO (or
      dropped); rate counters updated
===== ============================================================================================

``trigger_o`` rises at the end of cycle 5 and is high in cycles 6, 7, 8 and 9 after the
capture edge of the crossing sample set: exactly four cycles (one strobe period), whether or
not a strobe follows. It is high in the strobe cycle that ends at the second capture edge after
``E`` and low in those that end at the first and the third. **Latency: 2 sample periods**
(5 cycles from the capture edge to the rise of ``trigger_o``). A consumer that samples
``trigger_o`` at capture edges sees each trigger once, two periods after its sample set:
``cedar_wave`` with ``EXT_LATENCY`` = 2 places the window's trigger row on the crossing sample
set. Triggering periods in a row give a ``trigger_o`` high for as many strobe periods; a
consumer sampling at capture edges sees one trigger per period.

Discriminator
-------------

Per channel ``c``, on the raw sample ``x`` of every period, with level ``V``, hysteresis
``H`` and polarity from ``CH_LEVEL[c]`` (the same rule as ``cedar_wave``'s self-trigger):

.. code-block:: text

   positive:  cross = x >= V;   rearm = x < V - H   (V - H clamped at 0: 0 never re-arms)
   negative:  cross = x <= V;   rearm = x > V + H   (V + H clamped at 16383: never re-arms)
   hit       = armed && cross
   armed'    = armed ? !cross : rearm              (armed is 0 after reset)

A channel at or above ``C`` never hits. The arm state carries across rate gates.

Hit gates
---------

A hit of channel ``c`` in period ``n`` opens its gate for ``G`` periods (``CH_GATE[c]``, 1 to
64, of period ``n``'s settings): the channel is *gated* in periods ``n .. n + G - 1``. A hit
while the gate is open restarts it, so the channel is gated in every period that lies within
``G`` periods from and after one of its hits. In hardware a 6-bit count per channel is set to
``G - 1`` on a hit and counts down to 0 otherwise; ``gated = hit || count != 0``.

Terms
-----

Four terms ``t`` = 0 .. 3, each with a require mask ``Q_t``, a minimum multiplicity ``M_t``
(1 to 16), a veto mask ``V_t``, an enable ``e_t`` and a prescale ``N_t`` (1 to 65535). In each
period:

.. code-block:: text

   count_t     = popcount(gated & Q_t)                       (0 .. 16)
   cond_t      = e_t && count_t >= M_t && (gated & V_t) == 0
   fired_t     = cond_t && !cond_t(previous period)          (cond_t is 0 before period 0)
   triggered_t = fired_t && prescale_t passes

A term fires once, in the period its condition becomes true, and again only after the
condition has been false for at least one period. The condition includes the enable, so
enabling a term whose count is met fires it in the first period of the new setting.

*Prescale.* Each term has a countdown ``k_t`` (0 after reset). At each firing: if ``k_t = 0``
the firing *passes* (is triggered) and ``k_t`` is set to ``N_t - 1``, else ``k_t`` decreases
by one and the firing is suppressed. So the first firing after reset passes and then every
``N_t``-th: firings 1, ``N + 1``, ``2N + 1``, ... The countdown runs on across rate gates; a new
``N_t`` is used from the term's next pass. ``N_t`` = 1 passes every firing.

A period *triggers* when any term triggers in it. ``trigger_term_o`` is the lowest such ``t``.

Rate gates and settings
-----------------------

A *rate gate* is a run of consecutive sample periods. The first starts with period 0 (the
first capture after reset); a gate started with ``RATE_GATE`` = ``R`` lasts ``R`` periods, and
the next starts right after it. A write of ``CMD`` bit 0 ends the current gate early: the
period captured at the first capture edge after the edge that ends the write's access cycle
starts a new gate.

*Settings.* All discriminator settings (``CH_LEVEL``), gate lengths (``CH_GATE``), term
settings (``TERM_REQUIRE``, ``TERM_VETO``, ``TERM_CTRL``, ``TERM_PRESCALE``) and
``RATE_GATE`` are written into shadow registers and read back from them at once. At the
capture edge of a gate's first period all of them are copied together into the active set,
from the values they hold in that strobe cycle (a write that ends at that edge waits for the
next gate). Every period of a gate is processed with that gate's active set, so a gate never
counts with a mix of old and new settings. This holds because the active set is loaded at one
edge and stages 1 to 4 of the period before it have finished by that edge or use only
registered values (the countdown of stage 4 reloads from ``N`` of the active set: the period
before the gate's first completes stage 4 in the cycle that ends at that edge). After reset
the active set equals the reset values of the registers.

*Counters of a gate.* In each gate the block counts, per channel, the periods with a hit
(``hits``) and, per term, the periods in which the term triggered (``triggers``, after the
prescale). When the first period of the next gate reaches stage 5, the counts of the ended
gate, its length in periods and the incremented gate sequence number are copied together, in
one cycle, into the latched set (``CH_HITS``, ``TERM_COUNT``, ``GATE_PERIODS``,
``GATE_SEQ``), which is read by the register port. Software reads ``GATE_SEQ``, then the
counters, then ``GATE_SEQ`` again: equal values mean one consistent set. All these counters
are 32 bits and saturate.

Register map
------------

Word addresses of the register port (``addr[7:0]``); conventions of :doc:`companions`
(unmapped address or write to a read-only register: ``slverr``, nothing changes). Registers
reset to the values shown; counters reset to zero. Bits not named are ignored on write and
read as 0. Mask bits at or above ``C`` are ignored on write and read as 0.

=========== ==================== ==== ==========================================================
address     name                 type contents
=========== ==================== ==== ==========================================================
0x00        ``ID``               RO   ``0xCEDA`` in 31:16, ``BLOCK_TYPE_COINC`` (0x04) in 15:8,
                                      ``BLOCK_VERSION_1_0`` in 7:0
0x01        ``CMD``              WO   bit 0: end the rate gate (next period starts one);
                                      bit 1: flush. Reads as 0; writing it is never an error
0x02        ``RATE_GATE``        RW   ``R``, sample periods, 1 .. 2^32-1; 0 answers ``slverr``.
                                      Reset 100000000 (1 s)
0x03        ``STATUS``           RO   bit 0 block writer ring full, bit 1 flush pending or in
                                      progress, bit 2 record FIFO and output registers empty
0x04        ``GATE_SEQ``         RO   latched: rate gates completed
0x05        ``GATE_PERIODS``     RO   latched: length of the latched gate, periods
0x06        ``TRIGGERS``         RO   live: triggering periods (``trigger_o`` strobes)
0x07        ``DROPPED``          RO   live: coincidence records dropped (FIFO full)
0x08        ``BLOCKS``           RO   live: blocks exposed
0x10+4t     ``TERM_REQUIRE[t]``  RW   15:0 require mask ``Q_t``; reset 0
0x11+4t     ``TERM_VETO[t]``     RW   15:0 veto mask ``V_t``; reset 0
0x12+4t     ``TERM_CTRL[t]``     RW   bit 0 enable ``e_t``, 12:8 ``M_t`` (1 .. 16, else
                                      ``slverr``); reset disabled, ``M`` = 1
0x13+4t     ``TERM_PRESCALE[t]`` RW   15:0 ``N_t`` (1 .. 65535; 0 answers ``slverr``); reset 1
0x20+t      ``TERM_COUNT[t]``    RO   latched: periods in which term ``t`` triggered
0x40+c      ``CH_LEVEL[c]``      RW   13:0 level ``V``, 29:16 hysteresis ``H``, bit 31 negative
                                      polarity; reset ``V`` = 0x3FFF, ``H`` = 16, positive
0x50+c      ``CH_GATE[c]``       RW   6:0 ``G`` (1 .. 64, else ``slverr``); reset 4
0x60+c      ``CH_HITS[c]``       RO   latched: periods with a hit on channel ``c``
=========== ==================== ==== ==========================================================

``t`` is 0 .. 3; ``c`` is 0 .. ``C - 1`` (a channel register at or above ``C`` is unmapped).
The block answers every access in the first cycle of its access phase (``ready`` from a
register set in the setup cycle, read data taken in the setup cycle). A write takes effect in
the shadow at the edge that ends that cycle.

Coincidence record
------------------

One record per triggering period, three words, written through the shared block writer
(``block_type`` = ``BLOCK_TYPE_COINC``, ``max_record_words`` = 3, no stream source, ``CFG``'s
ring, poll, interrupt and flush-timeout fields). ``rec_ts_i`` is the record's timestamp;
``rec_drops_i`` the records dropped since the previous record that was pushed.

====== ======= =============================================================================
word   bits    field
====== ======= =============================================================================
0      31:28   terms triggered in the period (bit ``28 + t``)
0      27:24   terms fired in the period, before the prescale (bit ``24 + t``)
0      23:17   zero
0      16      gap: records were dropped just before this one
0      15:0    timestamp ``n`` bits 47:32
1      31:0    timestamp ``n`` bits 31:0
2      31:16   channels with a hit in period ``n`` (bit ``16 + c``)
2      15:0    gated pattern of period ``n`` (bit ``c``)
====== ======= =============================================================================

``n`` is the timestamp of the sample set whose crossing completed the coincidence: the period
in which the term became true. A block holds 338 records (1014 words, two words of padding).

*Overload.* A record that finds the FIFO full is dropped whole and counted (``DROPPED``,
and a 16-bit saturating pending count); ``trigger_o`` and the counters are not affected. The
next record pushed carries the pending count as its ``rec_drops_i`` and the gap flag; the
pending count restarts at zero. The block header's drop count is the sum over its records.

*Rate.* At most one record per period (4 cycles), three words: with ``gnt`` always high the
writer takes 338 records in 1029 cycles against 1352 cycles of records at the highest rate,
so the FIFO drains; it absorbs withheld grant for about ``fifo_depth`` periods.

*Flush.* ``CMD`` bit 1 sets a pending flush. It is passed on to the block writer in the first
cycle in which the FIFO and its output registers are empty and no record is being pushed;
from then until the writer reports the flush done, the record source offers no word (records
collect in the FIFO), so the writer closes and exposes the open block. A flush requested while
one is in progress is passed on after it.

Assertions
----------

Each unit ends with concurrent assertions: strobes at least four cycles apart; the period
token one cycle wide and in step with the capture; ``trigger_o`` high for exactly four cycles
per triggering period and rising exactly five cycles after the capture edge of that period;
a term fires at most once per rising condition (never in two periods in a row); the latched
set changes only in one cycle together with ``GATE_SEQ``; register ``ready`` only in an access
phase and for one cycle; FIFO never written full or read empty; word stream offers stable until
taken.
