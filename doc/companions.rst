Companion blocks: shared conventions
====================================

After the first release the instrument gains companion blocks: waveform-window capture
(``cedar_wave``), coincidence trigger, pulse-shape discriminator, timestamp synchronizer and
a triple-redundant configuration store. Each is a block of its own, with its own top, file
lists, benches and chapter, usable without ``cedar_daq``. This chapter fixes what they share.

::

              sample_strobe_o, sample_i (pads)
   cedar_daq ─────────────┬─────────────────┐
      │ reg master (0x09) ▼                 ▼
      │            ┌────────────┐ trigger ┌────────────┐
      │            │ companion  │────────►│ cedar_wave │   ...
      │            └─────┬──────┘         └─────┬──────┘
      ▼                  │ reg, mem             │ reg, mem
   cedar_reg_decoder ──► register ports of every companion
   cedar_mem_arbiter (N masters) ◄── memory ports of cedar_daq and the companions

Clock, reset and time
---------------------

Every block runs on ``clk_i`` (400 MHz) with ``rst_ni`` released through its own
``cedar_reset_sync``. Asynchronous pins pass a ``cedar_sync``. A block that sees samples takes
``sample_strobe_i`` (``cedar_daq``'s ``sample_strobe_o``, or any source that is high one cycle
in four) and the pad bus ``sample_i`` (``channels`` x 14 bits), and captures the bus at the
rising edge that ends a strobe cycle, as ``cedar_sample_capture`` does.

*Timestamp rule.* A block that time-tags counts capture edges from its reset release: the
sample set captured at the ``n``-th capture edge after reset release has timestamp ``n``
(48 bits, wrapping). With one reset and one strobe, every block's timestamp of a sample equals
``cedar_daq``'s (:doc:`overview`, strobe, phase and timestamp). A block that takes its strobe
from ``cedar_daq`` counts the edges of that strobe; ``cedar_daq`` raises its first strobe in
the fourth cycle after its own reset release, so both blocks' reset synchronizers must see the
same ``rst_ni``.

Register port
-------------

Run-time settings, status and counters of a companion are registers of 32 bits behind an
APB-style slave port, carried as ``reg_req_t`` and ``reg_rsp_t`` (``cedar_pkg``) and passed to
the block as the type parameters ``reg_req_t`` and ``reg_rsp_t``.

=========== ===== ==========================================================================
field       width meaning
=========== ===== ==========================================================================
``sel``     1     the block is addressed (setup and access phase)
``enable``  1     access phase
``write``   1     1 write, 0 read
``addr``    12    bits 11:8 block number (decoder), bits 7:0 register word address
``wdata``   32    write data
``ready``   1     the access phase ends in this cycle
``rdata``   32    read data, valid with ``ready`` on a read
``slverr``  1     with ``ready``: the access failed and changed nothing
=========== ===== ==========================================================================

A transfer is one setup cycle (``sel`` high, ``enable`` low) and an access phase (``sel`` and
``enable`` high) that lasts until ``ready``; the master holds every request field stable from
setup to the end of the access. A companion answers within four cycles of the start of the
access phase. A master may abandon an access phase that gets no ``ready`` (``cedar_daq`` does
after ``REG_TIMEOUT_CYCLES``): ``sel`` and ``enable`` then fall together, and a slave that
sees them fall before its ``ready`` drops the access without completing it.

Register-map convention, in every companion:

* address 0x00: identity, read only: ``BLOCK_ID_MAGIC`` in 31:16, the block type in 15:8
  (``BLOCK_TYPE_*``), the version in 7:0 (``BLOCK_VERSION_1_0`` = 0x10);
* status words and counters are read only; counters saturate; a set of counters that must be
  read consistently is latched together and documented as such;
* an unmapped address, or a write to a read-only register, answers with ``slverr`` and changes
  nothing;
* a setting that the datapath uses takes effect at the boundary the block's chapter states
  (the next sample period, window or gate), never as a mix of old and new values; a register
  read returns the value written, even before it takes effect, unless the chapter says
  otherwise.

A companion without wait states answers through ``cedar_reg_slave_rsp #(reg_req_t,
reg_rsp_t)``: its register unit decodes the address in the setup cycle (mapped, read only,
value refused, read data) and the shared unit registers the outcome, answers in the first
access cycle (``ready``, ``slverr``, ``rdata``) and marks that cycle for an accepted write, at
whose end the block applies it.

Register decoder (``cedar_reg_decoder``)
----------------------------------------

``cedar_reg_decoder #(BLOCKS, reg_req_t, reg_rsp_t)`` connects one master to ``BLOCKS``
slaves (1 to 16). Block number ``b`` (address bits 11:8) below ``BLOCKS`` selects slave ``b``:
only that slave sees ``sel`` and ``enable``, and its response is returned. A block number at
or above ``BLOCKS`` is answered by the decoder itself in the first access cycle, with
``ready`` and ``slverr`` high and ``rdata`` zero; no slave sees that transfer.
The decoder is combinational on the request and the selected response (it adds no cycle).

=============== ====== ================= ==================================================
port            dir    type              meaning
=============== ====== ================= ==================================================
``clk_i``       in     logic             clock, for the decoder's assertions only
``rst_ni``      in     logic             reset, for the decoder's assertions only
``reg_req_i``   in     ``reg_req_t``     from the master (``cedar_daq``'s register port)
``reg_rsp_o``   out    ``reg_rsp_t``     to the master
``blk_req_o``   out    ``reg_req_t``     ``[BLOCKS]``: to slave ``b``; ``write``, ``addr``,
                                         ``wdata`` as the master's, ``sel`` and ``enable``
                                         only for the addressed slave
``blk_rsp_i``   in     ``reg_rsp_t``     ``[BLOCKS]``: from slave ``b``
=============== ====== ================= ==================================================

A slave passes the whole 12-bit address on and decodes bits 7:0 only. While no transfer is
open (``sel`` low) the decoder returns the response of the slave that the address names (or
its own, with ``ready`` low); the master looks at a response only in access cycles, so that
value means nothing.

Register access from the console: opcode 0x09
---------------------------------------------

``cedar_daq`` has a register master port and the opcode 0x09, register access. Inside, the
command controller drives it as ``reg_req_o``/``reg_rsp_i`` (``reg_req_t``, ``reg_rsp_t``);
at the top it is the plain ports ``reg_sel_o``, ``reg_enable_o``, ``reg_write_o``,
``reg_addr_o[11:0]``, ``reg_wdata_o[31:0]``, ``reg_ready_i``, ``reg_rdata_i[31:0]``,
``reg_slverr_i``, all synchronous to ``clk_i`` (:doc:`overview`, top-level ports). The
outputs come from registers. The command has two argument words:

====== ==============================================================================
word   contents
====== ==============================================================================
1      bit 31: 1 write, 0 read; bits 11:8 block number; bits 7:0 register address;
       other bits ignored
2      write data (ignored on a read, but always present)
====== ==============================================================================

The controller runs one transfer. If ``ready`` comes with ``slverr`` low, the reply is
``ST_OK`` with one payload word on a read (the read data) and none on a write. If ``ready``
comes with ``slverr`` high, the reply is ``ST_REG_SLVERR`` with no payload. If ``ready`` has
not come ``REG_TIMEOUT_CYCLES`` cycles after the access phase started, the controller ends the
transfer (``sel`` and ``enable`` fall), replies ``ST_REG_TIMEOUT`` with no payload, and is
ready for the next doorbell; a ``ready`` that arrives after that is ignored. Both error
statuses count as command errors. The cycle-level rules (setup, access, the timeout counted
in access cycles) are in :doc:`commands`, register master port.

Memory port and arbiter
-----------------------

Every block that writes data has its own memory master with ``cedar_daq``'s request/grant
protocol and structs (:doc:`records`, memory port protocol). In a system,
``cedar_mem_arbiter #(MASTERS, MAX_READS, req_t, rsp_t)`` merges ``MASTERS`` (2 to 8)
masters onto the one external port with the rules of :doc:`records`: round robin at request
granularity (after an accepted request the next master in index order has priority), no
switch while the presented request waits for grant, reads held back at ``MAX_READS``
outstanding, read data routed in order through a tag FIFO, a stray ``rvalid`` reported.
``cedar_daq`` keeps its own two-master instance, with ``MAX_READS`` = ``CFG.max_reads``.

=============== ====== ============ =========================================================
port            dir    type         meaning
=============== ====== ============ =========================================================
``clk_i``       in     logic        clock
``rst_ni``      in     logic        reset (synchronized by the instantiating block)
``m_req_i``     in     ``req_t``    ``[MASTERS]``: master ``m``'s request registers
``m_rsp_o``     out    ``rsp_t``    ``[MASTERS]``: ``gnt`` only in the cycle its request is
                                    accepted, ``rvalid`` only for its own reads, ``rdata``
                                    the port's
``port_req_o``  out    ``req_t``    the one external port
``port_rsp_i``  in     ``rsp_t``    the one external port
``proto_err_o`` out    logic        one-cycle pulse, the cycle after a stray ``rvalid``
=============== ====== ============ =========================================================

Rules, cycle by cycle:

* A master is *eligible* when its ``req`` is high and it asks for a write, or for a read
  while fewer than ``MAX_READS`` reads are outstanding.
* *Priority*: after reset master 0 comes first. After a request of master ``k`` is accepted,
  the order for the next choice is ``k+1, k+2, ..., MASTERS-1, 0, ..., k`` (the first
  eligible master in it is chosen); when no request is accepted the order stays.
* *Lock*: a request presented without ``gnt`` is presented again, unchanged and from the same
  master, in every following cycle until it is accepted.
* The port request is the chosen master's request register passed through a multiplexer;
  ``port_req_o.req`` is high when a master is chosen. The choice depends only on the
  masters' request registers and the arbiter's own registers, never on ``gnt``, ``rvalid``
  or ``rdata``, which drive only enables and one gate each on the way to the masters. The
  arbiter's ``gnt`` follows the masters' requests of the same cycle, so a system that merges
  blocks through it is timed as one design.
* At each accepted read the master's index enters the tag FIFO (``MAX_READS_LIMIT`` entries);
  each ``rvalid`` with a read outstanding goes to the master at its head and pops it. An
  ``rvalid`` with none outstanding reaches no master and pulses ``proto_err_o``.
* ``MASTERS`` outside 2 .. 8 or ``MAX_READS`` outside 1 .. ``MAX_READS_LIMIT`` stops
  elaboration with ``$error``.

Blocks and the shared block writer
----------------------------------

Each data-writing companion has its own ring of 1024-word blocks with its own control area
(producer and consumer index) and its own interrupt, in exactly ``cedar_daq``'s block format
(:doc:`records`, block format) with its own block type in header word 0. One unit,
``cedar_block_writer``, serves ``cedar_daq`` and every companion.

``cedar_block_writer #(WCFG, req_t, rsp_t)``, with ``WCFG`` of type ``writer_cfg_t``, takes a
*word stream with record boundaries*:

=================== ===== ===================================================================
signal              width meaning
=================== ===== ===================================================================
``rec_valid_i``     1     a word of a record is offered
``rec_word_i``      32    the word
``rec_first_i``     1     the word is the first of its record
``rec_len_i``       10    with the first word: the record's length in words, 1 to
                          ``WCFG.max_record_words``
``rec_ts_i``        48    with the first word: the record's full timestamp
``rec_drops_i``     16    with the first word: records dropped just before this one
                          (saturating)
``rec_ready_o``     1     the word is taken in this cycle
=================== ===== ===================================================================

A record is written whole into one block: when a record's first word is offered and fewer
than ``rec_len_i`` payload words remain in the open block, the writer closes that block
(padded) and starts the record in the next. The header count is the number of records in the
block; ``T_H`` is the ``rec_ts_i`` of the block's first record; the drop count is the sum of
``rec_drops_i`` over the block's records. A source offers the words of one record on
consecutive offers, in order. Everything else (ring, slot check and polling, payload first,
header last, CRC, exposure only after every word is granted, flush, flush timeout, span limit,
one word per cycle with grant always high) is as in :doc:`records`. Stream mode exists where
``WCFG.stream_source`` is set; a companion ties its stream controls low.
