Waveform-window capture (``cedar_wave``)
=========================================

``cedar_wave`` keeps a continuous history of every channel's raw samples and, on a trigger,
writes a window of each selected channel's trace to memory: one trace record per channel, in
its own ring of 1024-word blocks. It is a companion block (:doc:`companions`): its own top,
reset synchronizer, register port, memory port and interrupt, usable without ``cedar_daq``.

Block diagram
-------------

::

   sample_strobe_i, sample_i ──► capture ──► row (C x 14 bit), timestamp n ──┐
   trigger_i ─────────────────► (sampled at the capture edge)                │
                                    │                                        ▼
                                    ▼                             ┌──────── ring 0 ────────┐
                               self-trigger ──► trigger ──► ring  │ 256 x 256 one-port RAM │
                               (16 channels)    decision   control├──────── ring 1 ────────┤
   register write (software) ─────────────────►   │          │    │ 256 x 256 one-port RAM │
                                                  ▼          ▼    └───────────┬────────────┘
                                          window descriptors, counters         │ frozen ring
                                                  │                            ▼
                                                  └──────────────────────► readout ──► word FIFO
                                                                                            │
   reg_req_i / reg_rsp_o ◄──► registers                    cedar_block_writer ◄── word stream
                                                           │ mem_req_o, mem_rsp_i, irq_o

=========================== ==============================================================
unit                        role
=========================== ==============================================================
``cedar_wave``              top: reset synchronizer, units, block writer
``cedar_wave_capture``      capture register, 48-bit timestamp, ``trigger_i`` sample, row
                            write strobe
``cedar_wave_self_trig``    per-channel level crossing with polarity and hysteresis
``cedar_wave_ctrl``         trigger decision, ring states, window placement, trigger
                            counters, window descriptors
``cedar_wave_rings``        the two history rings on ``cedar_ram_1rw`` and their port
                            multiplexers
``cedar_wave_readout``      trace records from the frozen ring: header, sample pairs, drops
``cedar_wave_fifo``         word FIFO between readout and block writer, with the record
                            side information
``cedar_wave_regs``         register map
``cedar_ram_1rw``           one-port RAM wrapper (shared): the rings
``cedar_ram_1r1w``          one-read one-write RAM wrapper (shared): the word FIFO
``cedar_block_writer``      blocks, ring, exposure, interrupt (shared, :doc:`companions`)
=========================== ==============================================================

Ports
-----

``cedar_wave #(CFG, req_t, rsp_t, reg_req_t, reg_rsp_t)``; ``C`` below is ``CFG.channels``.

==================== ====== ========= ===================================================
port                 dir    width     meaning
==================== ====== ========= ===================================================
``clk_i``            in     1         400 MHz core clock
``rst_ni``           in     1         asynchronous active-low reset
``sample_strobe_i``  in     1         high one cycle in four (``cedar_daq``'s
                                      ``sample_strobe_o``)
``sample_i``         in     14·C      channel ``c`` in bits ``14c+13 .. 14c``
``trigger_i``        in     1         external trigger, one sample period wide
``reg_req_i``        in     reg_req_t register port (:doc:`companions`)
``reg_rsp_o``        out    reg_rsp_t
``mem_req_o``        out    req_t     memory master (:doc:`records`, memory port)
``mem_rsp_i``        in     rsp_t
``irq_o``            out    1         pulse of ``irq_pulse_cycles``: a block was exposed
==================== ====== ========= ===================================================

``trigger_i`` and ``sample_i`` are synchronous to ``clk_i``. All outputs come from registers.

Port timing. The timing constraints of ``cedar_wave`` give its ports the figures of
``cedar_daq``'s (:doc:`overview`, port timing): a 2500 ps clock with 50 ps of uncertainty and,
per port group, delays in ps after the clock edge and a driving cell or a load:

=============== ====================================== ========= ========= =====================
group           ports                                  max delay min delay drive / load
=============== ====================================== ========= ========= =====================
synchronous in  ``sample_strobe_i``, ``sample_i``,     1000      0         ``BUFx2_ASAP7_75t_R``
                ``trigger_i``, ``reg_req_i``,
                ``mem_rsp_i``
asynchronous in ``rst_ni``                             1000      0         ``BUFx2_ASAP7_75t_R``
outputs         ``reg_rsp_o``, ``mem_req_o``,          1000      0         10 fF
                ``irq_o``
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

``CFG`` is of type ``cedar_wave_pkg::wave_cfg_t`` (default ``WAVE_CFG_DEFAULT``). The
package also holds the block's register addresses, header layout and flag bits.

=================== ============ ================================================== ==========
field               default      legal range                                        unit
=================== ============ ================================================== ==========
channels            16           1 .. 16                                            channels
ctrl_base           0x000030     any; +0 producer index, +1 consumer index          word addr
ring_base           0x004000     multiple of 1024                                   word addr
ring_blocks         8            power of two, 1 .. 256                             blocks
poll_interval       256          1 .. 65535                                         cycles
irq_pulse_cycles    16           1 .. 255                                           cycles
flush_timeout       0            0 (off) or 1 .. 2^32-1                             periods
fifo_words          256          256 or 512                                         words
=================== ============ ================================================== ==========

The control area and the ring must not overlap each other or any other block's areas.
``fifo_words`` is the depth of the word FIFO between readout and block writer (two
``fakeregfile_128x64`` macros at 256): it holds the longest trace (133 words) whole, with room
for a block change of the writer behind it (see the readout target).

Register map
------------

Word addresses of the register port (``addr[7:0]``); conventions of :doc:`companions`
(unmapped address or write to a read-only register: ``slverr``, nothing changes). All
registers reset to the value shown. Counters are 32 bits, saturate and reset to zero. Bits
not named below are ignored on write and read as 0 (``EXT_LATENCY`` checks its upper bits).

======= =============== ==== ============================================================
address name            type contents
======= =============== ==== ============================================================
0x00    ``ID``          RO   ``0xCEDA`` in 31:16, ``BLOCK_TYPE_WAVE`` (0x03) in 15:8,
                             ``BLOCK_VERSION_1_0`` in 7:0
0x01    ``CTRL``        RW   bit 0 external trigger enable, bit 1 software trigger enable,
                             bit 2 self-trigger enable; reset 0
0x02    ``CMD``         WO   bit 0: software trigger; bit 1: flush. Reads as 0; writing it
                             is never an error
0x03    ``WINDOW``      RW   7:0 ``P`` (pre-trigger rows), 24:16 ``W`` (rows); reset
                             ``P`` = 64, ``W`` = 256. A write with ``W`` = 0, ``W`` > 256
                             or ``P`` >= ``W`` answers ``slverr`` and changes nothing
0x04    ``CHAN_MASK``   RW   15:0 channels written out; bits at or above ``C`` read 0;
                             reset: all ``C`` channels
0x05    ``EXT_LATENCY`` RW   5:0 ``L``, sample periods (0 .. 63); reset 0. Bits above 5
                             must be 0, else ``slverr``
0x06    ``SELF_MASK``   RW   15:0 channels whose self-trigger may fire; bits at or above
                             ``C`` read 0; reset 0
0x07    ``STATUS``      RO   1:0 ring 0 state, 3:2 ring 1 state (0 free, 1 live,
                             2 frozen, 3 being read), 4 window armed, 5 readout busy,
                             6 block writer ring full, 7 flush pending or in progress
0x08    ``ACCEPTED``    RO   triggers accepted
0x09    ``LOST``        RO   triggers lost
0x0A    ``SHORT``       RO   triggers accepted with a short pre-trigger
0x0B    ``TRACES``      RO   trace records handed to the block writer
0x0C    ``DROPPED``     RO   trace records dropped (block writer ring full)
0x0D    ``DEAD``        RO   dead sample periods (no trigger could be accepted)
0x0E    ``BLOCKS``      RO   blocks exposed
0x20+c  ``SELF_LEVEL``  RW   channel ``c`` (``c`` < ``C``, else unmapped): 13:0 level,
                             29:16 hysteresis, bit 31 negative polarity; reset level
                             0x3FFF, hysteresis 16, positive
======= =============== ==== ============================================================

The block answers every access in the first cycle of its access phase (``ready`` from a
register set in the setup cycle). A write takes effect at the edge that ends that cycle; read
data are taken in the setup cycle.

When settings take effect. ``CTRL``, ``SELF_MASK``, ``WINDOW``, ``CHAN_MASK`` and
``EXT_LATENCY`` are latched together at each capture edge, from the values they hold in the
strobe cycle (the *row latch*), and each trigger decision uses the latched set of its row. So a
window is placed, filled and read out with the values of one row latch: a change takes effect
at the next window and never splits one. A ``SELF_LEVEL`` write takes effect at that channel's
next sample (level, hysteresis and polarity change together). Registers read back the value
written at once.

History rings
-------------

Each ring is a 256-row RAM of 256-bit rows (``cedar_ram_1rw``, one ``fakeram7_256x256``
macro). A row holds one sample period: channel ``c`` in bits ``14c+13 .. 14c``, zeros above
``14C``. A ring is in one of four states:

========== ===============================================================================
state      meaning
========== ===============================================================================
free       holds nothing of use; waits to become live
live       takes one row per sample period at consecutive addresses from 0 (mod 256)
frozen     holds a complete window; waits for the readout
read       the readout is reading its window
========== ===============================================================================

After reset ring 0 is live and ring 1 free. At most one ring is live. A live ring with a
window *armed* (accepted, post-trigger rows still to come) keeps writing until the window's
last row is written, then *freezes*; at that decision the other ring becomes live if it is
free (its first row is the next sample period's). If it is not free, no ring is live: rows are
not stored and every trigger is lost until the readout finishes a ring, which is then free and
becomes live in the same cycle. A ring whose readout finishes while another is live becomes
free.

::

   ring 0:  LIVE ──────── trigger ─── W-P rows ──► FROZEN ─► READ ───────────► FREE ── ...
   ring 1:  FREE ───────────────────────────────► LIVE ────────── trigger ─── ... ─► FROZEN
                                                  ▲ next row goes here

A window lies wholly in one ring; the readout only reads a ring that no longer takes rows, so
it never races the writer of the rows. ``live count`` is the number of rows written into the
live ring since it became live, saturating at 256.

Capture, timestamp and row pipeline
-----------------------------------

The block captures ``sample_i`` at the capture edge (the rising edge that ends a cycle with
``sample_strobe_i`` high), as ``cedar_sample_capture`` does. It keeps the 48-bit timestamp by
the timestamp rule (:doc:`companions`): the row captured at the ``n``-th capture edge after
its reset release is row ``n`` with timestamp ``n``. At the same edge it samples ``trigger_i``
and takes the *row latch* of the settings (the values the registers hold in the strobe cycle).
Row ``n`` then goes through three cycles, counted from the capture edge (cycle 1 begins at the
edge):

===== ===========================================================================================
cycle action
===== ===========================================================================================
1     row ``n`` written into the live ring (if any) at address ``k mod 256``, ``k`` the rows
      written into it since it became live; self-trigger comparators on row ``n``; low half
      of ``n - L``
2     trigger sources of row ``n`` resolved (below); high half of ``n - L``
3     *decision of row* ``n``: accept or lose, window placement, freeze, ring hand-over
===== ===========================================================================================

The strobe must be at least four cycles apart (an assertion checks it), so each row's decision
comes before the next row is written.

Trigger sources
---------------

Each source has its enable bit in ``CTRL``; a disabled source's triggers are ignored (not
counted).

*External* (``trigger_i``). ``trigger_i`` is sampled at each capture edge; high there is one
trigger. One sample period wide, it is seen at exactly one capture edge. Its *trigger row* is
``n - L``, where ``n`` is the row captured at that edge and ``L`` is ``EXT_LATENCY``: a source
that raises ``trigger_i`` ``L`` sample periods after the capture edge of the sample that caused
it gets its window placed on that sample. For ``cedar_coinc``, ``L`` is its stated latency.

*Software.* A write of ``CMD`` bit 0 while software triggers are enabled sets a pending flag.
Its trigger row is the first row whose cycle 2 comes after the write's ``ready`` cycle; the
flag clears when that row's sources are resolved (cycle 2), whether the trigger is then
accepted or lost. Software triggers written before that merge into one; the enable is the
``CTRL`` bit at the write.

*Self-trigger*, per channel ``c``, on the raw sample ``x`` of every row, with level ``V``,
hysteresis ``H`` and polarity from ``SELF_LEVEL[c]``:

.. code-block:: text

   positive:  cross = x >= V;   rearm = x < V - H   (V - H clamped at 0; 0 never re-arms)
   negative:  cross = x <= V;   rearm = x > V + H   (V + H clamped at 16383: never re-arms)
   fire      = armed && cross
   armed'    = armed ? !cross : rearm              (armed is 0 after reset)

The comparators and the arm state run on every row whatever the enables. A channel's fire
counts when self-triggers are enabled and its ``SELF_MASK`` bit is set; the trigger row is
``n``, and the header's self-trigger field is the set of channels whose counted fire was on
row ``n``.

Resolution (cycle 2). The internal sources (software, self) of row ``n`` have trigger row
``n``; the external one has ``n - L``. With ``L`` = 0 they are one trigger with every source
bit that fired. With ``L`` > 0 and both present, the external one is the candidate (its row is
earlier) and the internal one is lost.

Trigger decision and window placement
-------------------------------------

At the decision of row ``n`` a candidate with trigger row ``T = n - d`` (``d`` = ``L`` or 0)
is *lost* if there is no live ring, if the live ring has a window armed, or if ``live count <=
d`` (row ``T`` is not in the live ring). Otherwise it is *accepted*:

.. code-block:: text

   avail = min(live count, 256) - 1 - d       -- rows before T in the live ring
   P_a   = min(P, avail)                      -- pre-trigger rows of this window
   W_a   = P_a + (W - P)                      -- rows of the window, 1 .. 256
   S     = T - P_a                            -- first row; the window is rows S .. T + W - P - 1
   R     = (W - P - 1) - d                    -- rows still to be written after row n
   short = P_a < P

The window's trigger row ``T`` is at index ``P_a``; ``P_a`` rows precede it and ``W - P`` rows
(``T`` itself included) follow. If ``R <= 0`` the window's last row is already written and the
ring freezes at this decision (with ``R < 0`` the ring also holds rows after the window; they
are not read). Otherwise the window is armed and the ring freezes at the decision of row
``n + R``, the window's last row. Rows before ``S`` that the ring overwrites in the meantime
are never part of the window, because ``W <= 256``.

A *short pre-trigger* (``P_a < P``) happens when the trigger comes fewer than ``P`` rows after
the ring became live, or when ``L + P > 255`` leaves fewer rows in the ring; the window is
still captured with the rows there are, ``P_a`` and ``W_a`` in its header are the actual ones,
its traces carry the short flag, and ``SHORT`` counts it.

Dead time and lost triggers. ``LOST`` counts every lost trigger (two in one decision when an
internal and an external one with ``L`` > 0 are both lost, or one of them besides an accepted
one). ``DEAD`` counts the decisions at which no trigger could have been accepted (no live
ring, or a window armed, the decision that freezes it included). The number of triggers lost
since the previous accepted trigger (saturating at 65535) goes into every trace header of the
next accepted window, and its traces carry the lost flag when it is not zero; an internal
trigger lost at the decision that accepts an external one counts towards the window after.
``ACCEPTED`` counts accepted triggers; the *trigger number* in the header is the count of
accepted triggers before this one (32 bits, wrapping; the first is 0).

A window's descriptor holds ``S``, ``P_a``, ``W_a``, the trigger timestamp ``T``, the trigger
number, the source bits, the self-trigger channel set, the lost count and flags, and the
channel mask of its row latch; the readout uses nothing else.

Trace record
------------

One record per selected channel (``CHAN_MASK`` of the window, channels below ``C``), length
``5 + ceil(W_a / 2)`` words (at most 133). Header:

===== ======= ====================================================================
word  bits    field
===== ======= ====================================================================
0     31:28   channel
0     27:24   flags: 24 lost (triggers lost before this window), 25 short pre-trigger,
              26 gap (traces dropped before this one), 27 zero
0     23:19   zero
0     18:16   trigger source: 16 external, 17 software, 18 self
0     15:0    self-trigger channels of the trigger row (zero without the self source)
1     31:0    trigger timestamp ``T``, bits 31:0
2     15:0    trigger timestamp ``T``, bits 47:32
2     31:16   triggers lost since the previous accepted trigger (saturating)
3     31:0    trigger number
4     7:0     ``P_a``
4     15:8    zero
4     24:16   ``W_a``
4     31:25   zero
===== ======= ====================================================================

Samples: word ``5 + k`` holds rows ``S + 2k`` in bits 13:0 and ``S + 2k + 1`` in bits 29:16,
zeros in 15:14 and 31:30. With ``W_a`` odd the last word has the last row in 13:0 and zeros
in 31:14. The record's timestamp (``rec_ts_i``) is ``T``; its drop count (``rec_drops_i``) is
the number of traces dropped since the previous trace handed over (saturating at 65535).

Readout
-------

The readout takes frozen rings in the order they froze. For one window it walks the selected
channels in ascending order; for each it reads the window's rows ``S .. S + W_a - 1`` (mod
256), one row per cycle, registers the channel's 14 bits of the RAM output, pairs them and
pushes the words into the word FIFO; the FIFO feeds the block writer's word stream
(``rec_first_i`` on header word 0, ``rec_len_i``, ``rec_ts_i`` and ``rec_drops_i`` from a
side FIFO of record information). When every selected channel is done the ring is free (or
live at once, if no ring is live) from the second cycle after the last trace's drain cycle
(after the choice that drops it, if the last trace is dropped; after the start, if the mask
selects no channel); the next frozen ring's readout chooses its first channel one cycle later.

Per trace the readout spends one cycle choosing the channel, five cycles pushing the header,
``W_a`` cycles reading rows and one cycle letting the last pair reach the FIFO. It chooses a
channel only when the word FIFO has room for the whole trace and the side FIFO for one more
record (it holds four); the chosen trace is then pushed without a stop, so neither FIFO ever
overflows and no trace is ever left half pushed. Without room (grant withheld) the choice
waits, which holds the frozen ring, which makes the following triggers lost (counted). Nothing
is lost silently.

*Drops.* A trace whose choice finds no room, in a cycle before which the block writer has
reported its ring full (``ring_full_o``: the payload computer has not consumed blocks) in each
of the last ``RING_FULL_HOLD`` (64) cycles, is dropped whole: ``DROPPED`` counts it, the
readout goes to the next channel in the next cycle, and the next trace handed over carries the
gap flag and the drop count. Traces that fit wait in the FIFO until the ring has a slot. So a
stalled consumer never stops capture, while a withheld grant, a block change or the short
consumer-index read of a writer whose cached index merely looks full only delays the choice.

The block writer runs with ``block_type`` = ``BLOCK_TYPE_WAVE``, ``max_record_words`` = 133,
no stream source, and ``CFG``'s ring, poll, interrupt and flush-timeout fields. Its flush is
``CMD`` bit 1: the request is held until the readout is idle and the word FIFO empty, then
passed to the writer, which closes the open block (padded) and exposes it. Until the writer
reports the flush done (``flush_done_o``) the readout starts no trace, so the flush closes the
block it was asked for; a frozen ring meanwhile waits, and its traces may be dropped by the
rule above. A flush requested during one in progress is passed on after it.

Readout target
--------------

16 channels, ``W`` = 256, grant always high: at most 4,500 cycles from the capture edge of the
window's last row to the grant of the memory write of the last trace's last sample word.

=========================================================== ==========
step                                                        cycles
=========================================================== ==========
capture edge to decision (freeze), readout start            4
16 traces x (1 choose + 5 header + 256 rows + 1 drain)      4,208
last word: FIFO write, writer takes it, grant               3
block changes (two, after the 7th and 14th record)          0
total                                                       4,215
=========================================================== ==========

A trace of 256 samples is 133 words, so a block takes seven traces (931 words, 85 padding).
When the eighth does not fit the writer pads, writes the header and the producer index and
checks the next slot, about 100 cycles without taking words; the readout meanwhile pushes at
most one word every two row reads, about 50 words, and the FIFO still has room for the next
whole trace, so the row reads never stop. The writer then drains the FIFO at one word per
cycle, faster than the readout fills it. The bench's readout-target test measures 4,215
cycles, with the shared block writer. The row reads themselves (16 x 256 = 4,096 cycles, one row per cycle) are
the floor of any readout that reads a one-port ring channel by channel.

One-port RAM wrapper (``cedar_ram_1rw``)
-----------------------------------------

``cedar_ram_1rw #(WIDTH, DEPTH)``, shared like the other wrappers (:doc:`overview`,
wrappers): ports ``en_i``, ``we_i``, ``addr_i``, ``wr_data_i``, ``rd_data_o``. A cycle with
``en_i`` high writes ``wr_data_i`` (``we_i`` high) or reads (``we_i`` low); read data are on
``rd_data_o`` one cycle after the read and undefined after a cycle without a read. Arrays of
at most 4,096 bits are flops; larger ones are ASAP7 ``fakeram7_256x256`` macros (256 words of
256 bits, one port, no write mask; ports ``clk``, ``ce_in``, ``we_in``, ``addr_in``,
``wd_in``, ``rd_out``), banked by depth with the bank select registered, data narrower than
256 bits padded with zeros. The repository carries a simulation model of the macro with its
real port list, in the simulation file lists only (random contents at start, X on an
unwritten word where the simulator has X), and a port-only black box for elaboration. Contents
are not reset. An address at or above ``DEPTH`` is an assertion failure. A ring of 16
channels is one macro (224 of 256 bits used); a ring of one channel (3,584 bits) is flops.

Assertions
----------

Each unit checks its handshakes and invariants at its end: strobe spacing, at most one live
ring, no write to a ring that is not live, no read of a ring that is not being read, FIFO
never written full or read empty, one record at a time on the word stream with its length
kept, window parameters in range, register port protocol.
