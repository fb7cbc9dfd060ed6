Record path, memory and blocks
==============================

Record layout
-------------

A record is two 32-bit words, stored as one 64-bit ``record_t`` (word 0 in bits 31:0) in the
staging buffer, offered by the record feed to the block writer as a two-word record with its
rebuilt 48-bit timestamp, and written to a block as word 0 then word 1. A record never
straddles a block.

====== ======= ==============================================================
word   bits    field
====== ======= ==============================================================
0      31:28   channel
0      27:24   flags: 24 over-range, 25 long pulse, 26 gap, 27 zero
0      23:0    peak, unsigned Q14.10
1      31:0    timestamp of the maximum, low 32 bits
====== ======= ==============================================================

Full timestamps. The header carries the full 48-bit timestamp ``T_H`` of the block's first
record. A consumer recovers every record's full timestamp as
``T_H + sign_extend_32(ts_low - T_H[31:0])``. This is exact because every record of a block
lies within ``2^31`` sample periods of ``T_H``: a record's maximum precedes its emission by at
most ``long_pulse_limit`` samples, emission order is monotonic, and the block writer closes a
block once the current time is ``BLOCK_SPAN_LIMIT`` (``2^30`` periods, 10.7 s) past ``T_H``.
``T_H`` itself is exact however long grant is withheld or the ring stays full: the record feed
rebuilds each record's full timestamp from its low 32 bits while the record is younger than
``RECORD_AGE_LIMIT`` (``2^30`` periods) and drops every older record (record feed, below).

Record path at a glance
-----------------------

::

   dp0..dp3 ─► record_merge ─► staging_fifo ─► record_feed ─► block_writer ─► arbiter (M1)
               │ drop: merge     │ drop:         │ drop: record     word stream,
               │ FIFO full       │ staging full  │ too old          record boundaries
               └─ gap FIFO (counts of the drops before each flagged record) ─┘

Each drop point drops whole records and counts each dropped record once in the status counter
*records dropped* (``drop_inc_o`` of the feed: the merge's drops plus the feed's, per cycle).
The drops before a record that passes reach the block header with that record: the merge
flags the next record it writes to staging and queues its count in the gap FIFO; the feed adds
its own drops and hands the sum to the writer as the record's ``rec_drops``.

Record merge (``cedar_record_merge``)
-------------------------------------

Each datapath emits at most one record per cycle into its own FIFO of ``merge_fifo_depth``
records (flops). The merge forwards records to staging, one per cycle, in *emission order*:
by the sample period in which the record was emitted, then by channel number. All datapaths
run in step, so the records of one period arrive from all datapaths in the same four cycles
(``out_slot_o`` 0..3). The merge tags each record with the period it arrived in and, once the
period's slot 3 has passed, forwards that period's records in order of datapath, then slot.

The merge FIFO depth is 4 or 8 (``merge_fifo_depth``; other values are rejected at
elaboration). Records of datapath ``d`` wait until every record of earlier periods, and of the
lower datapaths in their own period, has been forwarded. In a period with a record on every
channel, all four of a datapath's records (above datapath 0) have arrived before the first of
them can leave, so a FIFO must hold four: one record on every channel in one sample period
passes the merge without a drop (record rate, below).

The merge drops whole records at two of the record path's three drop points:

* *merge FIFO full*: a record arriving at a full FIFO is dropped;
* *staging full*: a record the merge forwards while staging is full is dropped.

Every drop adds one to the status counter *records dropped* (saturating, 32 bits). Drops
since the last record accepted into staging are also counted in ``pending_gap`` (16-bit,
saturating). The next record accepted into staging after one or more drops carries the gap
flag (record flags bit 2), and its ``pending_gap`` value is pushed into the *gap FIFO* (8
entries of 16 bits); ``pending_gap`` restarts from zero; a drop in the cycle in which a
record is accepted counts towards the next accepted record. If the gap FIFO is full, that
record is dropped as well (and counted), so the gap FIFO never overflows. The record feed
pops one gap-FIFO entry for every gap-flagged record it takes from staging, whether it passes
or drops that record. So a block's header carries exactly the records dropped before its
records and after the previous block's, as seen at the drop points in the order they
happened; with staging-full drops (the case of a withheld grant) that is also the stream
order. The datapath never waits on the merge.

Interface: ``dp_rec_valid_i[NDP]``, ``dp_rec_i[NDP]`` (``record_t``), ``slot_i`` (the common
``out_slot_o``), ``tick_i``; to staging ``stg_wr_valid_o``, ``stg_wr_data_o``, ``stg_full_i``;
``gap_pop_i``, ``gap_count_o``, ``gap_empty_o``; ``drop_inc_o[2:0]`` (records dropped this
cycle); ``empty_o`` (all FIFOs empty and no period pending).

Staging FIFO (``cedar_staging_fifo``)
-------------------------------------

A 64-bit record FIFO of ``staging_depth`` records (default 256, 16 kbit) on
``cedar_ram_1r1w`` (two ``fakeregfile_128x64``). One write and one read per cycle. Outputs
``full_o``, ``empty_o``, ``level_o``. The read side is a valid/pop interface:
``rd_valid_o`` with ``rd_data_o`` shows the head; ``rd_pop_i`` takes it. A small prefetch
register stage hides the RAM's read latency, so a consumer can pop every cycle. ``full_o``
counts prefetched entries: it is high when ``staging_depth`` records are held in total.
Writing when full and popping when empty are assertion failures.

Record feed (``cedar_record_feed``)
-----------------------------------

The feed sits between staging (with the merge's gap FIFO) and the block writer. It checks the
age of the staging head, drops records that are too old, rebuilds the full timestamp of the
others and offers each as two words to the writer.

::

   staging head ──► age check (registered) ──► pop: drop (too old)  or  push ──► output
   T_now ─────────►  age, borrow, T_now[47:32]        │ gap FIFO pop            buffer (2)
                                                       └ pending drops ──► rec_drops
   output buffer head ──► word 0 (rec_first, rec_len = 2, rec_ts, rec_drops), word 1 ──► writer

*Age check.* The age of the head record is ``(T_now[31:0] - ts_low) mod 2^32`` sample periods,
``T_now`` being the current timestamp (``timestamp_o`` of the strobe generator). In every cycle
in which the head is the same record as in the cycle before, whether or not the writer takes
words, the feed computes the age and registers the verdict *too old* (``age >=
RECORD_AGE_LIMIT``) together with the subtraction's borrow (``ts_low > T_now[31:0]``) and
``T_now[47:32]``. In the next cycle it pops the head: a too-old record is dropped; any other
record is pushed into the two-record output buffer, if it has room, with its full timestamp
``{T_now[47:32] - borrow, ts_low}`` from the registered values. A new head is first checked
in the cycle after the pop, so the feed pops at most one record every two cycles, the
writer's rate for two-word records.

*Why the timestamp is exact.* The merge never waits on staging, so records enter staging a few
cycles after emission, in emission order; a record behind the head therefore has its maximum
at most ``long_pulse_limit`` samples before the head's, and is at most that much older. The
head is dropped no later than two cycles after its age reaches ``2^30``. So every record that
reaches the head is younger than ``2^30 + long_pulse_limit + 1 < 2^32`` periods, its age modulo
``2^32`` is its true age, and the verdict is right. A record that passes is younger than
``2^30`` at its check, and its rebuilt timestamp is exact; it keeps that timestamp in the
output buffer however long the writer then waits.

*Drops and gaps.* *Record too old* is the third drop point. A dropped record adds one, plus its
own gap count if it carries the gap flag (popped from the gap FIFO), to the feed's pending
count (16-bit, saturating). A passing record carries ``rec_drops`` = the pending count plus its
own gap count if it is gap-flagged (popped from the gap FIFO; saturating); the pending count
restarts at zero; the record's gap flag is set in word 0 when ``rec_drops`` is non-zero, so a
record following feed drops is flagged. ``drop_inc_o`` is the merge's ``drop_inc`` of the cycle
plus one for a feed drop (at most 6).

*Word stream.* The head of the output buffer is offered as word 0 (bits 31:0, with
``rec_first``, ``rec_len`` = 2, ``rec_ts`` the rebuilt timestamp and ``rec_drops``) and, once
that is taken, word 1; the entry is freed when word 1 is taken. The offer comes from registers
and stays unchanged until taken.

*Flush.* The feed passes the command controller's flush request on to the writer in the first
cycle in which staging and the output buffer are empty (in the cycle of the request if they are
empty then, as they always are in stream mode). The writer then finds no word offered at its
next record boundary only when every staged record has been written.

Interface: staging ``stg_valid_i``, ``stg_data_i``, ``stg_pop_o``; gap FIFO ``gap_pop_o``,
``gap_count_i``; ``timestamp_i``; ``merge_drop_inc_i[2:0]``, ``drop_inc_o[2:0]``;
``flush_req_i``, ``flush_req_o``; to the writer ``rec_valid_o``, ``rec_word_o``,
``rec_first_o``, ``rec_len_o``, ``rec_ts_o``, ``rec_drops_o``, ``rec_ready_i``.

Record rate
-----------

What the record path carries without a drop, with ``gnt`` always high. ``NDP`` is the number
of datapaths, ``D`` the merge FIFO depth, ``S`` the staging depth.

=================== =============================================== ==========================
stage               rate                                            reason
=================== =============================================== ==========================
merge, burst        one record on every channel in one sample       each FIFO holds its
                    period (``4·NDP`` records), when the merge      datapath's four records
                    holds no record of an earlier period            until the lower
                                                                    datapaths' are forwarded
merge, repeated     such a period every ``NDP + 1`` periods         forwarding takes ``4·NDP``
                    (``D`` = 4) or every ``NDP`` periods (``D`` =   cycles; at ``D`` = 4 the
                    8)                                              last FIFO is still full
                                                                    ``NDP`` periods on
merge to staging    1 record per cycle (4 per sample period,        one forward per cycle
                    400 M records/s)
feed                1 record per 2 cycles                           check, then pop
staging to memory   508 records per 1029 cycles (0.494 per cycle,   1016 payload, 8 header and
                    1.975 per sample period, 197 M records/s)       1 producer-index words,
                                                                    then 4 cycles to the next
                                                                    block's first word
=================== =============================================== ==========================

The block period: the writer issues one word per cycle from a block's first payload word to
its producer-index write (1025 words); the cycle after that write's grant it is idle, the next
cycle it checks the ring again (its registered check is one cycle stale after the producer
index steps), the next it opens the block, and in the one after that it places the first payload
word: 1025 + 4 = 1029 cycles per 508 records.

That holds while the ring check passes on the cached consumer index. When the cached index
shows the ring full, the writer reads the consumer index before it opens the block; with the
slot already free, and the previous read granted at least ``poll_interval`` cycles before, that
read costs ``5 + L`` cycles (``POLL_WAIT``, ``POLL_READ``, the read's grant, ``L`` cycles of
read latency, then two ``CHECK`` cycles, the first stale), 6 at ``L = 1``. After a read that
finds the consumer at most one block behind, at least the next ``ring_blocks - 1`` blocks open
on the cached index, so a consumer that keeps up costs at most ``(5 + L) / (ring_blocks - 1)``
cycles per block on average (0.86 at ``ring_blocks`` = 8 and ``L`` = 1: 1.973 records per sample
period); a ring of one block reads the index before every block.

So the long-run rate without drops is the writer's, 1.975 records per sample period summed
over all channels (at 16 channels, one record per channel every 8.1 periods on average). Above
it, staging fills at the difference: at ``r`` records per sample period into staging
(``r <= 4``) it absorbs about ``S / (r - 1.975)`` periods. Example, 16 channels pulsing
together every ``P`` periods: the merge passes them for ``P >= 5`` at ``D`` = 4 and ``P >= 4``
at ``D`` = 8; the writer keeps up for ``P >= 9``; at ``P = 5`` and ``S`` = 256 staging
overflows after about 256 / (3.2 - 1.975) = 209 periods (41 bursts).

Memory port protocol
--------------------

* A request is accepted in the cycle where ``req && gnt``. Until then ``req``, ``we``,
  ``addr`` and ``wdata`` are held stable. ``req`` never falls before its grant.
* At the chip's port ``gnt`` must not depend on the same cycle's ``req``.
* Grant may be withheld for any number of cycles.
* Writes are committed in the order granted.
* Reads return ``rvalid``/``rdata`` in request order, one cycle or more after the grant. At
  most ``max_reads`` reads are outstanding (granted and not yet answered).
* An ``rvalid`` with no read outstanding is a protocol error: counted (status), sticky in the
  status state word, otherwise ignored.

Memory arbiter (``cedar_mem_arbiter``)
--------------------------------------

Two masters, the command controller (M0) and the block writer (M1), each speaking the same
protocol. Round robin at request granularity: after a request is accepted, the other master
has priority. The arbiter never switches master while the presented request waits for grant.
A read is presented to the port only while fewer than ``max_reads`` reads are outstanding;
the master's identity is pushed into a tag FIFO at its grant, and each ``rvalid`` is routed to
the master at the FIFO head, which is then popped. A master sees ``gnt`` only in the cycle its
request is accepted and ``rvalid`` only for its own reads. ``proto_err_o`` pulses on a stray
``rvalid``.

Memory map
----------

=========================== ============ ========================================
area                        words        written by
=========================== ============ ========================================
``mailbox_base`` + 0..15    16           flight software (command block)
``reply_base`` + 0..15      16           chip (reply header at +0, payload +1..)
``ctrl_base`` + 0           1            chip: producer index
``ctrl_base`` + 1           1            payload computer: consumer index
``ring_base`` + 1024·i      1024 each    chip: ring slot ``i``, ``0 <= i < ring_blocks``
=========================== ============ ========================================

Ring and exposure
-----------------

The producer index ``P`` is the number of blocks exposed since reset (32 bits, wrapping);
the consumer index ``Cn`` is the number of blocks the payload computer has consumed. Block
number ``P`` goes to slot ``P mod ring_blocks``. The ring is full when ``P - Cn ==
ring_blocks``. Before the writer writes the first word of a block it checks the slot against
the last consumer index it has read (0 after reset). If the ring is full it reads
``ctrl_base + 1`` again until a slot is free, each read presented ``poll_interval`` cycles
after the previous read's grant (so with grant always high the reads are ``poll_interval +
1`` cycles apart); meanwhile records collect in staging and then drop (staging full).

The writer writes the payload first, then the header, then ``P + 1`` to ``ctrl_base + 0``:
that write is the exposure. Only after every word of the block has been granted does it
issue the producer-index write, and only after that write has been granted does it pulse
``block_irq_o`` and count the block exposed. No partial block is ever exposed, however long
grant is withheld; record order in memory is staging order, because every request is held
until granted and requests are issued in order. With ``gnt`` always high the writer issues one
word per cycle from the first payload word to the producer-index write.

Block format
------------

=========== ============================================================================
word        contents
=========== ============================================================================
0           magic and type: ``0xCEDA`` in 31:16, header length 8 in 15:8, type in 7:0
            (``0x01`` events, ``0x02`` stream; a companion's own ``BLOCK_TYPE_*``)
1           sequence number: the block's number ``P`` (0 for the first block after reset)
2           count: records in the block (event) or payload words (stream: 1016)
3           flags: bit 0 drop (drop count non-zero), bit 1 padded, bit 2 stream
4           drop count: records dropped before this block's records (saturating)
5           timestamp low: ``T_H[31:0]``
6           timestamp high: ``T_H[47:32]`` in 15:0, zero above
7           CRC-32 of the payload words 8..1023
8..1023     payload: records (event) or counter words (stream); unused words ``PAD_WORD``
            (0x00000000)
=========== ============================================================================

The CRC is CRC-32 as in zlib and IEEE 802.3 (reflected polynomial 0xEDB88320, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF) over the 4064 payload bytes, each word taken least
significant byte first. It is computed on the fly, one word per cycle, as the payload is
issued (in address order, so granted order).

Event blocks of ``cedar_daq`` hold up to ``RECORDS_PER_BLOCK`` = 508 records. ``T_H`` is the
first record's full timestamp (``rec_ts`` of the word stream). A block is *open* from the cycle
the writer places its first payload word into its request register until it closes. It
closes, always at a record boundary (never inside a record), when:

* its last payload word is the last word of a record (not padded; 508 two-word records);
* the command controller requests a flush (stop) and no word is offered;
* ``flush_timeout`` is non-zero and that many sample periods have passed since it opened;
* the current timestamp is ``BLOCK_SPAN_LIMIT`` past ``T_H``;
* the offered record is longer than the payload words left (never with two-word records).

In all but the first case the remaining payload words are written with ``PAD_WORD`` and the
padded flag is set; in the last case the record then starts the next block. An empty block
is never opened, so a flush with nothing open exposes nothing.

Stream blocks (opcode 0x02): the payload is 1016 words of a 32-bit counter that starts at 0
with each stream command and continues across blocks; header count 1016, flags stream, drop
count 0, ``T_H`` the timestamp in the cycle the writer places the block's first payload word
into its request register (the cycle before the word is on the writer's memory-master port;
the memory port may show it later, behind a waiting request of the command controller). The
writer streams the commanded number of blocks (0: until stop). A flush during a stream
completes the stream block in progress, one whose first payload word was placed into the
writer's request register in or before the cycle of the flush request (it is never padded),
and ends the stream; a flush while the writer waits for a free slot ends the stream at once,
without another block (a consumer-index read already issued is answered first). Stream
blocks use the same ring, slot check and exposure.

Block writer (``cedar_block_writer``)
-------------------------------------

``cedar_block_writer #(WCFG, req_t, rsp_t)`` is the one block writer of ``cedar_daq`` and of
the companion blocks (:doc:`companions`). ``WCFG`` (``writer_cfg_t``) holds the ring
(``ctrl_base``, ``ring_base``, ``ring_blocks``), ``poll_interval``, ``irq_pulse_cycles``,
``flush_timeout``, the block type of record blocks, the longest record ``max_record_words``
(1 to 1016) and ``stream_source`` (stream mode built). ``cedar_daq`` passes
``daq_writer_cfg(CFG)``: type ``BLOCK_TYPE_EVENT``, two-word records, stream mode built. Each
field is checked at elaboration.

Named states, in order of a block: ``IDLE``, ``CHECK`` (slot free?), ``POLL_WAIT``,
``POLL_READ`` and ``POLL_RESP`` (ring full), ``PAYLOAD``, ``PAD``, ``HEADER``, ``EXPOSE`` and
``EXPOSE_WAIT`` (producer index). Interface: word stream ``rec_valid_i``, ``rec_word_i``,
``rec_first_i``, ``rec_len_i``, ``rec_ts_i``, ``rec_drops_i``, ``rec_ready_o``
(:doc:`companions`, blocks and the shared block writer); ``timestamp_i``, ``strobe_i``; control
``stream_start_i`` (pulse) with ``stream_blocks_i[31:0]``, ``flush_req_i`` (pulse),
``flush_done_o`` (pulse), ``streaming_o``, ``ring_full_o``; ``block_exposed_o`` (pulse,
producer write granted), ``block_irq_o`` (stretched to ``irq_pulse_cycles``); memory master
``mem_req_o``, ``mem_rsp_i``.

Word stream: an offered word stays offered, unchanged, until ``rec_ready_o``; ``rec_ready_o``
is high in the cycle the writer places the word into its request register, so it follows the
grant of the word before. In an open block at a record boundary the writer pads if a close
condition holds, else takes an offered record whose ``rec_len_i`` fits the payload words left,
else closes padded. Inside a record it takes the record's next words as they are offered. The
header count is the number of records, the drop count the saturating sum of their
``rec_drops_i``.

Flush: after ``flush_req_i`` the writer goes on taking every record offered, closes the open
block (padded) at the first record boundary at which no word is offered, exposes it, and
pulses ``flush_done_o`` once it is idle with no word offered. Its source passes a flush on
only when it will offer nothing more (the record feed waits until staging and its buffer are
empty); the command controller asks for a flush only when no record can still arrive (see
:doc:`commands`). A source that has more records to come holds them from the cycle of
``flush_req_i`` until ``flush_done_o``, as the companion blocks do: a word offered while the
flush is pending (from ``flush_req_i`` to the cycle before ``flush_done_o``, through a stream
block, a wait for a free slot and the exposure) would be taken into another block that the
same flush closes. The writer asserts that none is.

Sharing the writer is sound under three obligations on a source, which ``cedar_record_feed``
meets:

* it offers the words of a record without waiting for further input: the writer closes
  blocks only at record boundaries, so a record left half offered holds off the flush
  timeout, the span limit and the flush;
* every ``rec_ts_i`` is exact, and no record lies ``2^31`` periods or more before the first
  record of its block: the span limit bounds a block's time range only forward from ``T_H``
  (``cedar_daq``'s records lie at most ``long_pulse_limit`` periods before it);
* it passes a flush on only when it will offer nothing more until ``flush_done_o``.
