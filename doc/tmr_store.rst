Triple-redundant configuration store (``cedar_tmr_store``)
==========================================================

``cedar_tmr_store`` holds configuration words that must not drift in orbit. Every word is kept
in three copies in flip-flops; reads and a parallel output of the whole image take the bitwise
majority of the three. A scrubber walks the words, rewrites every copy that disagrees with the
majority and counts what it repaired; each full pass computes a CRC-32 of the voted image for
flight software to compare with its own. The store's own control state is triplicated too, so
that a single upset anywhere in the block's state corrects itself. It is a companion block
(:doc:`companions`): its own top, reset synchronizer, register port and interrupt, usable
without ``cedar_daq``. It writes no blocks to memory and has no memory port.

Block diagram
-------------

::

                 ┌────────────────────────── cedar_tmr_copies ───────────────────────┐
   reg_req_i ──► │ copy_q[0][w] ─┐                                                   │
  cedar_tmr_regs │ copy_q[1][w] ─┼─► vote (per word) ─┬─► image_q[w] ────────────────┼─► image_o
  (capture,      │ copy_q[2][w] ─┘                    ├─► read mux (register addr) ──┼─► rdata
   execute) ───► │    ▲ write: register, injection,   └─► voted word at scrub addr   │
  ◄── reg_rsp_o  │    │        scrub write-back         three copies at scrub addr   │
                 └────┼──────────────────────────────────────────┬───────────────────┘
                      │ scrub step, word address                 │ word, disagreeing copies
                 ┌────┴──────────────── cedar_tmr_scrubber ──────▼───────────────────┐
                 │ interval timer, word address ─► stage register ─► counters,       │
                 │                                                  last correction, │
                 │                                cedar_tmr_crc32 ─► pass CRC, passes│
                 └─────────────────────────────────────────────┬─────────────────────┘
                                                               │ correction
                                        interrupt pending, mask ┴──► irq_o

=========================== ==================================================================
unit                        role
=========================== ==================================================================
``cedar_tmr_store``         top: reset synchronizer, units
``cedar_tmr_regs``          register port: request capture, register map, control registers,
                            interrupt, fault-injection sequence
``cedar_tmr_copies``        the three copies of the store, per-word voters, ``image_o``
                            register, read and scrub multiplexers, write priority
``cedar_tmr_scrubber``      interval timer, word walk, corrections, pass CRC and pass count
``cedar_tmr_crc32``         CRC-32 of one 32-bit word (XOR network)
``cedar_tmr_state``         triplicated state register: three copies, voted, written back
                            every cycle
``cedar_tmr_vote``          bitwise majority of three vectors
``cedar_reset_sync``        reset synchronizer wrapper (shared)
=========================== ==================================================================

Ports
-----

``cedar_tmr_store #(CFG, reg_req_t, reg_rsp_t)``; ``N`` below is ``CFG.words``.

============= ====== ========= ==============================================================
port          dir    width     meaning
============= ====== ========= ==============================================================
``clk_i``     in     1         400 MHz core clock
``rst_ni``    in     1         asynchronous active-low reset
``reg_req_i`` in     reg_req_t register port (:doc:`companions`)
``reg_rsp_o`` out    reg_rsp_t
``image_o``   out    N x 32    voted image, registered: word ``w`` is ``image_o[w]``
                               (packed, ``[N-1:0][31:0]``)
``irq_o``     out    1         level: a correction is pending and not masked
============= ====== ========= ==============================================================

All outputs come from registers.

Port timing. The timing constraints of ``cedar_tmr_store`` give its ports the figures of
``cedar_daq``'s (:doc:`overview`, port timing): a 2500 ps clock with 50 ps of uncertainty and,
per port group, delays in ps after the clock edge and a driving cell or a load:

=============== ====================================== ========= ========= =====================
group           ports                                  max delay min delay drive / load
=============== ====================================== ========= ========= =====================
synchronous in  ``reg_req_i``                          1000      0         ``BUFx2_ASAP7_75t_R``
asynchronous in ``rst_ni``                             1000      0         ``BUFx2_ASAP7_75t_R``
outputs         ``reg_rsp_o``, ``image_o``, ``irq_o``  1000      0         10 fF
=============== ====================================== ========= ========= =====================

The maximum delays leave 40 % of the cycle to the register master and the logic that takes
``image_o``; the minimum delays are 0 because the driving parts' minimum clock-to-output and
the receivers' hold time are not known. ``rst_ni`` enters only the reset synchronizer's
asynchronous clear and has a false path. So an output must be valid 1450 ps after the edge, and
hold at the inputs is a real check. These are the constraints' figures; ``make pnr`` is the
target whose sign-off checks them, and it lays out ``cedar_daq`` only, so for this block they
are not yet checked.

Configuration struct
--------------------

``CFG`` is of type ``cedar_tmr_pkg::tmr_cfg_t`` (default ``TMR_CFG_DEFAULT``). The package
also holds the register addresses, the injection key and the layouts of the triplicated state.

======================== ============ ============================== =========================
field                    default      legal range                    meaning
======================== ============ ============================== =========================
``words``                64           1 .. 128                       words in the store (N)
``scrub_interval_reset`` 256          0 .. 2^24-1                    ``SCRUB_INTERVAL`` after
                                                                     reset, cycles; 0: off
``reset_image``          all zeros    any                            ``reset_image[w]`` is
                                                                     word ``w`` after reset
                                                                     (``[127:0][31:0]``;
                                                                     words at or above N
                                                                     unused)
======================== ============ ============================== =========================

The store resets to ``reset_image``, not to zeros, so that a configuration is valid from the
first cycle after reset, before flight software has written anything. The three copies and
``image_o`` reset to the same image; a reset is not counted as a correction.

Register map
------------

Word addresses of the register port (``addr[7:0]``); conventions of :doc:`companions`. An
unmapped address, a write to a read-only register, a write with a reserved bit set and an
out-of-sequence injection write answer ``slverr`` and change nothing. Counters are 32 bits,
saturate at 2^32-1 and reset to 0. Reserved bits read as 0.

========== ==================== ===== =====================================================
address    name                 type  contents
========== ==================== ===== =====================================================
0x00       ``ID``               RO    ``0xCEDA`` in 31:16, ``BLOCK_TYPE_TMR`` (0x07) in
                                      15:8, ``BLOCK_VERSION_1_0`` in 7:0
0x01       ``PARAMS``           RO    7:0 ``N``
0x02       ``SCRUB_INTERVAL``   RW    23:0 cycles from one scrub step to the next; 0 stops
                                      the scrubber. Reset ``scrub_interval_reset``. Every
                                      accepted write restarts the walk at word 0
0x03       ``IRQ_MASK``         RW    bit 0: 1 masks the correction interrupt. Reset 1
0x04       ``IRQ_STATUS``       W1C   bit 0: a correction is pending. Writing 1 clears it,
                                      writing 0 leaves it; reset 0
0x05       ``STATUS``           RO    bit 0 scrubber on (``SCRUB_INTERVAL`` != 0); bit 1
                                      the last full pass was dirty (below); 3:2 injector
                                      state (0 idle, 1 armed, 2 mask loaded); 14:8 the
                                      word the next scrub step visits
0x06       ``CORRECTIONS_0``    RO    corrections of copy 0
0x07       ``CORRECTIONS_1``    RO    corrections of copy 1
0x08       ``CORRECTIONS_2``    RO    corrections of copy 2
0x09       ``LAST_CORRECTION``  RO    6:0 word address of the last correcting step; 10:8
                                      the copies it rewrote (bit ``8+c``: copy ``c``);
                                      bit 31: a correction has happened since reset
0x0A       ``PASS_COUNT``       RO    full passes completed since reset
0x0B       ``PASS_CRC``         RO    CRC-32 of the voted image of the last full pass;
                                      0 before the first
0x0C       ``INJ_KEY``          RW    write ``TMR_INJECT_KEY`` (0xFA17_1EC7): arm the
                                      injector; any other value: disarm. Reads the
                                      injector state (as ``STATUS`` 3:2) in 1:0
0x0D       ``INJ_MASK``         RW    bit mask of the flip; accepted only when armed or
                                      loaded (then state loaded), else ``slverr``. Reads
                                      the mask; reset 0
0x0E       ``INJ_FIRE``         WO    6:0 word address, 9:8 copy. Accepted only when the
                                      mask is loaded, with address < N and copy < 3, else
                                      ``slverr``; flips the masked bits of that copy's
                                      word and disarms. Reads as 0
0x80 + w   ``WORD[w]``          RW    store word ``w``, ``w`` < N (else unmapped); reset
                                      ``reset_image[w]``
========== ==================== ===== =====================================================

``PASS_CRC`` and ``PASS_COUNT`` change in the same cycle; to read a consistent pair, read
``PASS_COUNT``, ``PASS_CRC``, ``PASS_COUNT`` and repeat while the two counts differ. An attempt
succeeds only if no pass completes between the A0 of its first and of its third read, ``D``
cycles apart: ``D`` is at least 6 (three transfers back to back), far more through the
console's register access. With a constant nonzero interval a pass completes every ``N x I``
cycles, so if ``N x I`` <= ``D`` every attempt fails and the procedure never ends. Then read the
pair with the scrubber stopped: write 0 to ``SCRUB_INTERVAL``, read ``PASS_COUNT`` and
``PASS_CRC`` (they hold while it is off), write the interval back; the pass in progress at the
stop is abandoned (Scrubber, pass CRC) and the walk restarts at word 0.

Transfer timing
---------------

The slave captures the request fields in the setup cycle (into triplicated registers; no logic
between the port and those flops), executes in the first access cycle and answers in the
second: one wait state, ``ready`` high in the second access cycle with ``rdata`` and
``slverr``.

::

   cycle        S (setup)     A0 (access)            A1 (access)
   sel/enable   1 / 0         1 / 1                  1 / 1
   slave        capture       execute: decode, write ready, rdata, slverr
                request       at the edge ending A0,
                              read the vote in A0

A write takes effect at the edge that ends A0. A read returns the register's value, or the
store word's majority of the three copies, as they are in A0. If ``sel`` and ``enable`` are
not both high in the cycle after a setup cycle the captured request is dropped unexecuted: a
master that abandons a transfer after its setup cycle (after a reset of its own, or an upset)
changes nothing in the store and gets no ``ready``. The slave's assertions check that a
dropped request has no effect; they do not require every setup cycle to be followed by an
access phase.

The store
---------

*Copies.* ``cedar_tmr_copies`` holds ``copy_q[c][w]``, ``c`` = 0, 1, 2, ``w`` < N, 32 bits
each, in flip-flops. A register write of ``WORD[w]`` writes all three copies at once. Between
writes the copies hold: they are corrected only by the scrubber, so that every repair is seen
and counted.

*Vote.* Every word has its own voter: ``voted[w] = (c0 & c1) | (c1 & c2) | (c0 & c2)``
bitwise. The voted words feed three things:

================== ===================================================================
consumer           latency
================== ===================================================================
``image_o``        ``image_q[w]`` takes ``voted[w]`` at every edge: ``image_o`` shows in
                   cycle ``t`` the majority of the copies in cycle ``t - 1``. A write
                   (edge ending A0) reaches ``image_o`` in the cycle after ``ready``
register read      the read multiplexer selects ``voted[addr]`` in A0; ``rdata``
                   (registered) with ``ready`` in A1
scrubber           the word and the copies at the scrub address, in the step cycle
================== ===================================================================

``image_q`` is an output register, reloaded from the vote every cycle and not triplicated: an
upset in it shows on ``image_o`` for one cycle and is gone at the next edge. Reads never pass
through it. Its assertion therefore allows one bit of ``image_o`` to differ from the vote of
the cycle before, and never the same bit in two cycles running.

*Write priority.* In one cycle a word's copies take, in this order: a register write of
``WORD[w]`` (all three copies take ``wdata``); a fault injection into ``w`` (one copy takes its
value XOR the mask, the other two hold); the scrub write-back of ``w`` (all three take
``voted[w]``); else they hold. A register write or an injection to the word being scrubbed in
the same cycle therefore wins: the scrub step of that word writes nothing back, counts
nothing, leaves ``LAST_CORRECTION`` and the interrupt alone, and feeds the word's old voted
value to the pass CRC; the walk moves on as usual.

Scrubber
--------

The scrubber has a timer ``T`` (24 bits) and the address ``P`` of the next word (7 bits),
both 0 after reset. In a cycle with ``SCRUB_INTERVAL`` = ``I`` != 0 and ``T`` = 0 it makes a
*step* at word ``P``: ``T`` becomes ``I - 1`` and ``P`` the next word (``N - 1`` is followed
by 0); in other cycles ``T`` counts down to 0. So steps come every ``I`` cycles, the first in
the first cycle after the internal reset release (with a nonzero reset interval), and a pass takes
``N x I`` cycles. An accepted write of ``SCRUB_INTERVAL`` sets ``T`` = 0 and ``P`` = 0 at the
edge ending its A0: with a nonzero value the new walk's first step is at word 0 in A1. A step
in A0 itself still happens, at the old address. Writing 0 stops the scrubber; it then keeps
``T`` = 0 and ``P`` = 0.

A step at word ``w`` in cycle ``t``:

========= ==================================================================================
cycle     action
========= ==================================================================================
``t``     the three copies of ``w`` and their majority are selected; copy ``c`` *disagrees* if
          it differs from the majority in any bit. Unless a register write or injection to
          ``w`` happens in ``t``, all three copies take the majority at the edge ending ``t``
          (a copy that agreed is unchanged), and the disagreeing copies are registered
``t + 1`` for each disagreeing copy ``c``, ``CORRECTIONS_c`` counts one; if any copy
          disagreed, ``LAST_CORRECTION`` takes ``w`` and the copy set, and the interrupt
          becomes pending; the CRC takes the voted word (below). All of these are visible to
          a read whose A0 is ``t + 2`` or later
``t + 3`` ``irq_o`` is high if the interrupt is pending and not masked
========= ==================================================================================

A correction is one rewritten copy of one word: several upset bits in one copy of one word
between two steps at that word count once. An upset is repaired at the next step at its word,
at most ``N x I`` cycles after it happened, unless ``SCRUB_INTERVAL`` is written in between.

*Two copies of a bit upset.* If two copies of the same bit of a word are upset before the
scrubber reaches it, the majority is the upset value: ``image_o`` and reads show it, and the
step rewrites the one correct copy with it and counts a correction of that copy. The word then
holds the wrong value in all three copies until flight software writes it again. The pass CRC
exposes it: the next full pass's ``PASS_CRC`` differs from flight software's own CRC of what it
wrote. The store does not detect it otherwise.

*Pass CRC.* The CRC-32 of a pass is the zlib CRC-32 (reflected polynomial 0xEDB88320, initial
value 0xFFFFFFFF, final XOR 0xFFFFFFFF, as the block CRC of :doc:`records`) of the voted words
0 to ``N - 1`` in address order, each least significant byte first, each as voted in its step
cycle. The step at word 0 starts a pass; the step at word ``N - 1`` completes it, and in its
``t + 1`` ``PASS_CRC`` takes the CRC and ``PASS_COUNT`` counts one. An accepted write of
``SCRUB_INTERVAL`` (0 included) whose A0 comes before the pass's last step abandons the pass:
no CRC, no count. If the last step is in the write's A0 itself, that step belongs to the old
walk (above) and the pass completes: ``PASS_CRC`` and ``PASS_COUNT`` change in A1, as for any
last step, and the new walk starts at word 0.

A pass is *dirty* if a register write of any ``WORD[w]`` took place in any cycle from its first
step to its last step, inclusive; ``STATUS`` bit 1 is the dirty bit of the last completed
pass. A dirty pass's CRC may mix old and new values. Injections do not make a pass dirty.

Interrupt
---------

``IRQ_STATUS`` bit 0 is set at the edge ending ``t + 1`` of a step that rewrote a copy, and
cleared by a write of 1; a set and a clear in the same cycle leave it set. ``irq_o`` is a
register that takes pending AND NOT ``IRQ_MASK`` every cycle, so a clear or an unmask in A0
reaches ``irq_o`` in the cycle after ``ready``.

Fault injection
---------------

For tests and flight self-test a keyed sequence flips chosen bits of one copy of one word:

1. write ``TMR_INJECT_KEY`` to ``INJ_KEY`` (state armed);
2. write the bit mask to ``INJ_MASK`` (state loaded; it may be written again while loaded);
3. write the copy number (9:8) and word address (6:0) to ``INJ_FIRE``: at the edge ending its
   A0, ``copy_q[copy][addr]`` takes its value XOR the mask, and the injector returns to idle.

An accepted write to any other register disarms the injector (state idle, mask kept); reads do
not. An injection into one copy never changes the vote of a word whose other copies agree; the
scrubber repairs it and counts it at its next step, exactly as an upset.

Triplicated state
-----------------

Besides the store's copies, every flip-flop that holds state across cycles is one of three
copies of a ``cedar_tmr_state`` register: its three copies ``copy_q[0..2]`` feed a voter, the
next value is computed from the voted value only, and *all three copies take that next value at
every edge*, whether the value changes or not. An upset of one copy is therefore overwritten by
the voted value at the next edge and never reaches the logic: control state corrects itself in
one cycle, unobserved. The store's copies are the exception: they hold between writes and are
corrected by the scrubber.

Hierarchical names for the bench (under the ``cedar_tmr_store`` instance); every one is an
unpacked array of three packed vectors. The layouts are the packed structs of ``cedar_tmr_pkg``.

================================ ======= ======================================================
name                             width   contents (``cedar_tmr_pkg`` type)
================================ ======= ======================================================
``u_copies.copy_q[c][w]``        32      store word ``w``, copy ``c`` (not written back)
``u_regs.u_xfer.copy_q[c]``      42      ``xfer_t``: request captured, write flag, address
                                         and write data
``u_regs.u_ctrl.copy_q[c]``      60      ``ctrl_t``: ``SCRUB_INTERVAL``, ``IRQ_MASK``,
                                         interrupt pending, injector state and mask
``u_scrub.u_walk.copy_q[c]``     31      ``walk_t``: timer ``T`` and next word ``P``
``u_scrub.u_stage.copy_q[c]``    43      ``stage_t``: step of the previous cycle: valid, word
                                         address, disagreeing copies, voted word
``u_scrub.u_pass.copy_q[c]``     33      ``pass_t``: running CRC, dirty flag of the pass
``u_scrub.u_status.copy_q[c]``   172     ``status_t``: three correction counters, last
                                         correction, pass count, pass CRC, dirty bit
================================ ======= ======================================================

Not triplicated: ``u_copies.image_q`` (reloaded from the vote every cycle), the response
registers ``u_regs.ready_q``, ``u_regs.rdata_q``, ``u_regs.slverr_q`` and the interrupt
register ``u_regs.irq_q`` (reloaded every cycle from voted state: an upset corrupts at most one
cycle of ``ready``, ``rdata``, ``slverr`` or ``irq_o``), and the reset synchronizer
``u_reset_sync``, whose flops reset the block when upset.

The three copies of a triplicated register have the same next value, so synthesis would merge
them into one flip-flop and drop the voter; the RTL marks their flops ``keep``. The store's
copies are marked too. Checked: the layout flow's synthesis of the default configuration
keeps 9,372 flip-flops, the count of the RTL (6,144 store, 2,048 image, 1,143 triplicated,
35 output, 2 reset synchronizer).

*Assertions.* Each unit ends with concurrent assertions: the register handshake (ready in the
second access cycle, one cycle long, response fields only with ready, a failed access and a
setup cycle without an access phase change nothing), the vote against a second formulation
of the majority, the read and scrub multiplexers against each word's vote, a register write
taking effect also on the word being scrubbed, a scrub write-back leaving the vote unchanged,
a blocked step counting nothing, each correction counted once per copy and nothing else
counted, steps ``SCRUB_INTERVAL`` apart, injection only from the loaded state, ``irq_o``
following pending and mask. They check voted values, so they hold while at most one copy
of a bit is upset, and ``image_o`` against the vote as above, so that one upset of
``image_q`` passes. An upset of two copies of one bit of a triplicated register trips the
``cedar_tmr_state`` assertion, as it should; so does a deposit of one value into all three
copies of such a register (a bench does it to reach counter saturation), which is outside
the single-upset rule: a bench that deposits pauses the assertions for that edge.

Timing
------

Every path starts and ends at a flip-flop inside the block or at a port register:

============================================ ===================================================
path                                         logic
============================================ ===================================================
port → request capture                       a 2-to-1 multiplexer per copy
captured request → copies, control, rsp      vote, 8-bit decode, write enable fan-out; the
                                             read multiplexer (N-to-1 AND-OR of voted words,
                                             then the register select)
copies → scrub stage                         vote of the address, N-to-1 AND-OR multiplexer of
                                             each copy, vote, compare, 32-input OR
scrub stage → CRC, counters                  vote, one 32-bit word of CRC (XOR network of at
                                             most 64 inputs per bit) or one 32-bit saturating
                                             increment
copies → ``image_q``                         vote (one gate level)
============================================ ===================================================

At N = 128 the multiplexers are seven levels deep; no path has an adder behind a multiplexer.
Checked: the layout flow's synthesis of the default configuration and a slow-corner setup check
of its netlist before placement (no wire parasitics) give a worst slack of 0.78 ns, on the path
from the port's ``sel`` and ``enable`` through the execute gating to the copies' write
enables; the worst register-to-register path (scrub stage through the CRC to the pass CRC) has
1.41 ns. Placement and routing have not been run.
