Channel datapath
================

Each ``cedar_channel_dp`` serves four channels by time division: one sample per cycle in slot
order, busy every cycle, never stalling, so no sample is ever dropped. It has four recursive
stages in series, each exactly four cycles long, so the state a channel writes in one cycle
comes back to the stage's input exactly when that channel's next sample arrives (C-slow).
Each channel's state lives in the stage's pipeline registers; there is no state RAM and no
channel ever sees another's state.

::

   in reg ─► baseline (4) ─► IIR 1 (4) ─► IIR 2 (4) ─► peak detect (4) ─► record
             ▲_state_|       ▲_state_|    ▲_state_|    ▲_state_|

A stage's four cycles are a ring: the slot that leaves the stage's last register re-enters
its first register in the next cycle together with that slot's next sample. The stages are
joined feed-forward, so slot alignment holds end to end. The latency from the datapath input
to the record output is fixed by the design and at most ``DP_LATENCY`` cycles.

Every sample carries with it, through the whole datapath: slot, valid, timestamp, run flag,
over-range flag, and an *apply* marker used for coefficient switching (below). The four
samples of a set share one timestamp, so the datapath keeps it once per set rather than once
per pipeline cycle.

Formats
-------

============================== =============== =========================================
quantity                       format          width
============================== =============== =========================================
sample code ``x``              unsigned int    14 (0 .. 16383)
baseline ``b``                 unsigned Q14.12 26
baseline-corrected ``d``       signed int      15
filter input/state/output      signed Q15.12   27
coefficient ``k``              unsigned Q0.16  16 (``k_code`` / 65536)
threshold ``thr``              unsigned int    14
peak field                     unsigned Q14.10 24
============================== =============== =========================================

Baseline tracker (``cedar_baseline``)
-------------------------------------

The inputs are DC-coupled, so the tracker runs from reset, whether or not the chip is
running. Per channel it holds ``b`` (Q14.12), a *seeded* bit, an 8-bit hold-off counter and
a 16-bit count ``over`` of consecutive samples beyond the guard, all reset to zero. Channel
configuration fields used: ``shift`` S (0..15), ``guard`` G, ``holdoff`` H, ``negative`` P;
from the configuration struct, ``long_pulse_limit`` L. For each sample ``x`` of the channel:

.. code-block:: text

   b_use  = seeded ? b : x << 12          -- the first sample after reset seeds
   dev    = x - (b_use >> 12)             -- signed 15 bit, the integer part of b
   diff   = (x << 12) - b_use             -- signed 27 bit
   if !seeded:                    b' = x << 12;  hold' = 0;        over' = 0
   elif |dev| > G and over+1 == L: b' = x << 12;  hold' = 0;        over' = 0  -- re-seed
   elif |dev| > G:                b' = b_use;    hold' = H;        over' = over + 1  -- freeze
   elif hold > 0:                 b' = b_use;    hold' = hold - 1; over' = 0
   else:                          b' = b_use + (diff >>> S);        hold' = 0; over' = 0
   seeded' = 1
   d = P ? -dev : dev, then clamped to [-16383, 16383]

``d`` is the stage output for this sample. ``b'`` always lies between ``b_use`` and ``x<<12``,
so it never leaves its range. A shift of 0 makes ``b`` follow ``x`` at once.

The re-seed keeps a DC-coupled channel alive after an offset step larger than the guard (or
after a reset that seeded the tracker inside a pulse): the step is frozen out like a pulse
for ``L`` samples, so the peak detector sees one long pulse (one record with the long-pulse
flag, if the channel is running and enabled), and then the tracker takes the new level from
the L-th deviating sample on. ``d`` of that sample is still taken from the old ``b_use``.

Four-cycle split (suggested): subtract; compare and barrel shift; add; select and register.

IIR section (``cedar_iir_section``, two in series)
--------------------------------------------------

``y += k·(u - y)`` per channel, with ``k1`` in section 1 and ``k2`` in section 2. The state
``y`` (Q15.12, reset to 0) carries 12 fractional bits so that a small ``k`` leaves no dead band
at the integer level. Section 1 takes ``u = d << 12``; section 2 takes ``u = y1`` (section 1's
output, not truncated).

.. code-block:: text

   e      = u - y                          -- signed 28 bit, exact
   p      = e * k_code                     -- signed 44 bit, exact (k_code unsigned 16 bit)
   delta  = (p + 2^15) >>> 16              -- round half up
   y'     = sat_27(y + delta)
   output = y'

The loop is split into exactly four cycles: (1) subtract; (2) multiply, first half: the two
28 x 8 partial products ``e*k[7:0]`` and ``e*k[15:8]``; (3) multiply, second half: their sum with
the rounding constant, shifted; (4) add with saturation, which writes ``y'``. On the ASAP7 slow
corner a 16 x 16 multiply takes 1.5 ns of the 2.5 ns cycle; the 28 x 16 multiply therefore
takes two stages.

Because ``0 <= k < 1``, ``y'`` lies between ``y`` and ``u`` and the saturation never acts on
legal inputs; it is there so that no state can wrap. ``k_code = 0`` freezes the section.

Bound against a floating-point filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each step rounds by at most half an LSB (2^-13 in integer units), and the section's error
decays by ``(1 - k)`` per step, so the fixed-point output differs from the exact recursion
``y[n] = y[n-1] + k (u[n] - y[n-1])`` (``scipy.signal.lfilter([k], [1, k - 1], u)`` with
``k = k_code / 65536``) by at most ``8 / k_code`` integer units for section 1, and by at most
``8 / k1_code + 8 / k2_code`` for section 2 fed by section 1, for ``k_code >= 1``. The SciPy
cross-check test fails beyond this bound (plus 1e-9 for double rounding).

Peak detector (``cedar_peak_detect``)
-------------------------------------

Per channel a state machine on section 2's output ``v`` (Q15.12), with the channel's
threshold ``thr`` compared as ``v > thr << 12`` (*above*). State, all reset: ``state``
(IDLE, ARMED, LONG), ``max`` (Q15.12), ``max_ts`` (48 bit), ``len`` (16 bit), ``ovr`` (1 bit).

.. code-block:: text

   IDLE:  if above: state = ARMED; max = v; max_ts = ts; len = 1; ovr = or_flag
   ARMED: if above:
             len = len + 1; ovr |= or_flag
             if v > max: max = v; max_ts = ts        -- first maximum wins on ties
             if len == long_pulse_limit: EMIT(long = 1); state = LONG
          else: EMIT(long = 0); state = IDLE
   LONG:  if !above: state = IDLE                     -- no record for the tail

``or_flag`` is the over-range flag of the sample: its raw code was 0 or 16383. ``EMIT`` in
the ARMED state uses the values after that sample's update (on the falling sample: the values
of the pulse, which that sample does not change). The record is

================ ==============================================================
field            value
================ ==============================================================
channel          ``4·DP_INDEX + slot``
peak             ``min(2^24 - 1, (max + 2) >> 2)``: ``max`` rounded to Q14.10
timestamp        ``max_ts`` (the record carries the low 32 bits)
flags            bit 0 over-range (``ovr``), bit 1 long pulse, bit 2 gap (set later,
                 by the record merge), bit 3 zero
================ ==============================================================

A record is emitted only if the emitting sample belongs to a running period and the
channel's active configuration (for that sample) has ``enable`` set. The state machine runs
in every case, so a pulse that is in flight when run rises is completed but not reported
unless its end falls in a running period.

Peaks keep 12 effective bits across a 4000:1 amplitude range: for pulses from 4 to 16000
codes, the rms difference between the peak field and the peak of the same pulse through an
exact (floating-point) filter is below 2^-12 of the peak.

Saturation
----------

Every adder and every stage output saturates at its width; nothing wraps. A raw code of 0 or
16383 is processed as it is (it is already at the rail) and marks the sample over-range.

Coefficient banks and switching
-------------------------------

Each channel has an *active* set ``{k1, k2, threshold}`` plus channel configuration
``{enable, negative, shift, guard, holdoff}``, reset to ``COEF_RESET`` (k1 = k2 = 0x4000,
threshold 100) and ``CHAN_CFG_RESET`` (enabled, positive, shift 6, guard 64, holdoff 32),
and a *shadow* copy written by the command controller.

* Write: the controller presents ``bank_wr_valid_i`` with a ``bank_wr_t`` (channel, which
  bank, the values) for a channel whose ``bank_busy_o`` bit is low. The write is accepted at
  that rising edge; the channel's bank becomes *pending*.
* Switch: the first sample of that channel on the datapath input in a later cycle is the
  *switching sample*. It, and every later sample of the channel, is processed in every stage
  with the new set; every earlier sample in flight finishes with the old set. The switching
  sample carries the apply marker; each stage copies the shadow values into its own active
  copy for that slot when the marker reaches it. No sample sees a mix.
* Report: when the switching sample enters, the datapath pulses ``bank_applied_o`` with the
  channel and the sample's timestamp; the controller returns this timestamp in its reply.
* Busy: ``bank_busy_o[slot]`` is high from the accepted write until the switching sample has
  left the last stage. A second write to the same channel waits in the controller meanwhile;
  it is held, not lost. A write presented while busy is a protocol violation (assertion).

Unit interface: ``cedar_channel_dp #(CFG, DP_INDEX)``
-----------------------------------------------------

======================== ===== ==========================================================
port                     dir   meaning
======================== ===== ==========================================================
``in_valid_i``           in    the slot carries a channel below ``CFG.channels``
``in_tick_i``            in    a slot is on the input (every cycle after the first capture)
``in_slot_i[1:0]``       in    slot of the sample on the input
``in_sample_i[13:0]``    in    raw code
``in_ts_i[47:0]``        in    timestamp of the sample
``in_run_i``             in    the sample belongs to a running period
``bank_wr_valid_i``      in    shadow-bank write for a channel of this datapath
``bank_wr_i``            in    ``bank_wr_t``; ``channel`` is the global channel number
``bank_busy_o[3:0]``     out   per slot: a write is pending or in flight
``bank_applied_o``       out   pulse: a switching sample entered
``bank_applied_slot_o``  out   its slot
``bank_applied_ts_o``    out   its timestamp
``out_tick_o``           out   a slot leaves the last stage this cycle
``out_slot_o[1:0]``      out   its slot
``out_valid_o``          out   it was a valid sample (counts as processed)
``rec_valid_o``          out   a record is emitted with it
``rec_o``                out   ``record_t`` (flags bit 2 zero)
======================== ===== ==========================================================

All datapaths are driven in step, so ``out_slot_o`` is the same on every datapath in every
cycle.
