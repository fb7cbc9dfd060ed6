Record path, memory and blocks
==============================

Record layout
-------------

A record is two 32-bit words, stored as one 64-bit ``record_t`` (word 0 in bits 31:0) in the
staging buffer and written to a block as word 0 then word 1. A record never straddles a block.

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
The writer derives ``T_H`` from the first record's low 32 bits and the current timestamp
``T_now`` as ``T_now - ((T_now[31:0] - ts_low) mod 2^32)``; this is exact while a record
spends less than ``2^32`` sample periods (42.9 s) between its maximum and the writer taking it
from staging, which only a memory that withholds grant, or a consumer that leaves the ring
full, for that long can break (listed under known issues).

Record merge (``cedar_record_merge``)
-------------------------------------

Each datapath emits at most one record per cycle into its own FIFO of ``merge_fifo_depth``
records (flops). The merge forwards records to staging, one per cycle, in *emission order*:
by the sample period in which the record was emitted, then by channel number. All datapaths
run in step, so the records of one period arrive from all datapaths in the same four cycles
(``out_slot_o`` 0..3). The merge tags each record with the period it arrived in and, once the
period's slot 3 has passed, forwards that period's records in order of datapath, then slot.

Drops are whole records, at exactly two points:

* *merge FIFO full*: a record arriving at a full FIFO is dropped;
* *staging full*: a record the merge forwards while staging is full is dropped.

Every drop adds one to the status counter *records dropped* (saturating, 32 bits). Drops
since the last record accepted into staging are also counted in ``pending_gap`` (16-bit,
saturating). The next record accepted into staging after one or more drops carries the gap
flag (record flags bit 2), and its ``pending_gap`` value is pushed into the *gap FIFO* (8
entries of 16 bits); ``pending_gap`` restarts from zero; a drop in the cycle in which a
record is accepted counts towards the next accepted record. If the gap FIFO is full, that
record is dropped as well (and counted), so the gap FIFO never overflows. The block writer
pops one gap-FIFO entry for every gap-flagged record it takes from staging and adds it to
the block's drop count. So a block's header carries exactly the records dropped before its
records and after the previous block's, as seen at the two drop points in the order they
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

Memory port protocol
--------------------

* A request is accepted in the cycle where ``req && gnt``. Until then ``req``, ``we``,
  ``addr`` and ``wdata`` are held stable. ``req`` never falls before its grant.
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
            (``0x01`` events, ``0x02`` stream)
1           sequence number: the block's number ``P`` (0 for the first block after reset)
2           count: records in the block (event) or payload words (stream: 1016)
3           flags: bit 0 drop (drop count non-zero), bit 1 padded, bit 2 stream
4           drop count: records dropped before this block's records (saturating)
5           timestamp low: ``T_H[31:0]``
6           timestamp high: ``T_H[47:32]`` in 15:0, zero above
7           CRC-32 of the payload words 8..1023
8..1023     payload: records (event) or counter words (stream); unused words ``PAD_WORD``
=========== ============================================================================

The CRC is CRC-32 as in zlib and IEEE 802.3 (reflected polynomial 0xEDB88320, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF) over the 4064 payload bytes, each word taken least
significant byte first. It is computed on the fly, one word per cycle, as the payload is
issued (in address order, so granted order).

Event blocks hold up to ``RECORDS_PER_BLOCK`` = 508 records. ``T_H`` is the first record's
full timestamp. A block is *open* from the cycle the writer places its first payload word
into its request register until it closes. It closes when:

* it holds 508 records (not padded);
* the command controller requests a flush (stop);
* ``flush_timeout`` is non-zero and that many sample periods have passed since it opened;
* the current timestamp is ``BLOCK_SPAN_LIMIT`` past ``T_H``.

In the last three cases the remaining payload words are written with ``PAD_WORD`` and the
padded flag is set. An empty block is never opened, so a flush with nothing open exposes
nothing.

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

Named states, in order of a block: ``IDLE``, ``CHECK`` (slot free?), ``POLL_WAIT`` and
``POLL_READ`` (ring full), ``PAYLOAD``, ``PAD``, ``HEADER``, ``EXPOSE`` (producer index).
Interface: staging ``stg_valid_i``, ``stg_data_i``, ``stg_pop_o``; gap FIFO ``gap_pop_o``,
``gap_count_i``; ``timestamp_i``, ``strobe_i``; control ``stream_start_i`` (pulse) with
``stream_blocks_i[31:0]``, ``flush_req_i`` (pulse), ``flush_done_o`` (pulse), ``streaming_o``,
``ring_full_o``; ``block_exposed_o`` (pulse, producer write granted), ``block_irq_o``
(stretched to ``irq_pulse_cycles``); memory master ``mem_req_o``, ``mem_rsp_i``.

Flush: after ``flush_req_i`` the writer takes every record still in staging, closes the open
block (padded) if there is one, exposes it, and then pulses ``flush_done_o``. The command
controller asks for a flush only when no record can still arrive (see :doc:`commands`).
