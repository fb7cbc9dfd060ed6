Commands
========

Flight software writes a command block into the mailbox (``mailbox_base``, 16 words) and
raises ``doorbell_i``. The command controller synchronizes the pin, detects the rising edge,
reads the command word, validates it, reads the argument words (reads pipelined up to
``max_reads`` outstanding), executes, writes the reply payload to ``reply_base + 1 ..``, then
the reply header to ``reply_base + 0`` last, and pulses ``reply_irq_o`` once the header write
has been granted.

Command word and reply header
-----------------------------

=========== ================= =================================================
bits        command word      reply header
=========== ================= =================================================
31:24       sync marker 0xA5  status code
23:16       sequence tag      sequence tag of the command
15:8        argument words N  reply payload words
7:0         opcode            opcode of the command
=========== ================= =================================================

Both decode as their opcode in the low byte; an echo command's first word decodes as 0x01,
as in the reference thesis's functional tests (section 2.3).

Validation, in this order; the first failure gives the error reply:

1. sync marker not 0xA5: ``ST_ERR_SYNC``;
2. ``N`` greater than 15 (beyond the mailbox): ``ST_ERR_LENGTH``;
3. opcode not assigned: ``ST_ERR_OPCODE``;
4. ``N`` not what the opcode takes: ``ST_ERR_ARGS``.

An error reply has length 1 and carries the offending command word as its payload word. The
controller then returns to idle; the next doorbell starts afresh (resynchronization). A
refusal (device, channel, busy) has length 0 and leaves all state unchanged.

Opcodes
-------

====== ============ ======================================== ===================================
opcode command      arguments (N)                            reply payload
====== ============ ======================================== ===================================
0x01   echo         w1 .. wN (0 .. 15)                       w1 .. wN
0x02   stream       block count, 0 = until stop (1)          none
0x03   spi          ``{8'b0, presel, rw, reg[6:0], data}``   read: ``{24'b0, read byte}`` (1);
                    (1); bits 23:0 are the frame             write: none
0x04   coef         channel, k1, k2, threshold (4)           apply timestamp low, high (2)
0x05   run          none (0)                                 timestamp of the first running
                                                             period, low, high (2)
0x06   stop         none (0)                                 timestamp of the first stopped
                                                             period, low, high (2)
0x07   status       none (0)                                 9 counter words (below)
0x08   channel cfg  channel, ``chan_cfg_t`` word (2); the    apply timestamp low, high (2)
                    word: bit 0 enable, 1 negative, 7:4
                    shift, 21:8 guard, 31:24 holdoff; other
                    bits ignored
0x09   reg          ``{write, 19'b0, block[3:0], reg[7:0]}`` read: the register's value (1);
                    (bit 31 write, other bits ignored),      write: none
                    write data (2)
====== ============ ======================================== ===================================

Argument fields above their width are ignored (k in 15:0, threshold in 13:0, channel in 3:0
after the range check on the whole word, rw is bit 15 with 1 = read).

* **echo** copies the argument words.
* **stream** is refused with ``ST_REFUSED_BUSY`` while running or streaming. Otherwise it
  starts the block writer's stream mode and replies at once.
* **spi**: a preselection byte that is none of ``presel_adc``, ``presel_clk``,
  ``presel_dac`` is refused with ``ST_REFUSED_DEVICE`` and no pin moves. Otherwise the SPI
  master sends the frame; the reply follows the frame's end.
* **coef** and **channel cfg**: a channel word at or beyond ``CFG.channels`` is refused with
  ``ST_REFUSED_CHANNEL``. Otherwise the controller waits while the channel's bank is busy
  (a previous write not yet drained), writes the shadow bank, waits for the datapath's
  ``bank_applied`` report and replies with the switching sample's timestamp.
* **run** is refused with ``ST_REFUSED_BUSY`` while streaming. Otherwise it raises ``run``
  and replies, after the next capture edge has latched it, with that period's timestamp.
  Run while running replies the same way, with the timestamp of the first period whose capture
  edge comes after the command is decoded.
* **stop** lowers ``run``; after the next capture edge (the first stopped period) it waits
  ``DP_LATENCY`` cycles for the datapaths to drain and one sample period more for the record
  merge's registered input, then for the record merge to be empty,
  then asks the block writer to flush, waits for ``flush_done``, and replies with the first
  stopped period's timestamp. Stop while streaming ends the stream after the block in
  progress. Stop while idle replies at once in the same way.
* **reg** runs one transfer on the register master port (below): a write of word 2 to, or a
  read of, register ``reg`` of block ``block`` (the system's register decoder routes the
  block number, :doc:`companions`). ``ready`` with ``slverr`` low gives ``ST_OK``, with the
  read data as the payload word on a read and no payload on a write; ``ready`` with
  ``slverr`` high gives ``ST_REG_SLVERR`` and no payload; no ``ready`` within
  ``REG_TIMEOUT_CYCLES`` access cycles ends the transfer and gives ``ST_REG_TIMEOUT`` and no
  payload. Word 2 is always fetched, and ignored on a read.
* **status** replies with the counters below: one snapshot of all counters, taken after the
  command word is read and before the reply is written; the two words of the 48-bit sample
  count come from the same cycle.

Status counters
---------------

All saturate at their maximum and reset to zero.

===== ==================================================================================
word  counter
===== ==================================================================================
1     samples processed, bits 31:0 (valid samples leaving the datapaths; 48-bit counter)
2     samples processed, bits 47:32 in 15:0
3     records emitted by the datapaths
4     records dropped (both drop points)
5     blocks exposed
6     command errors (every reply whose status is not ``ST_OK``)
7     doorbell overruns
8     memory protocol errors (stray ``rvalid``)
9     state: bit 0 running, bit 1 streaming, bit 2 protocol error seen (sticky), bit 3 ring
      full (writer waiting for a slot)
===== ==================================================================================

Status codes
------------

====== ====================== ===========================================================
code   name                   meaning
====== ====================== ===========================================================
0x00   ``ST_OK``              done
0x01   ``ST_ERR_OPCODE``      unknown opcode
0x02   ``ST_ERR_SYNC``        bad sync marker
0x03   ``ST_ERR_LENGTH``      argument count beyond the mailbox
0x04   ``ST_ERR_ARGS``        argument count not what the opcode takes
0x05   ``ST_REFUSED_DEVICE``  preselection byte with no device
0x06   ``ST_REFUSED_CHANNEL`` channel at or beyond ``CFG.channels``
0x07   ``ST_REFUSED_BUSY``    run while streaming, or stream while running or streaming
0x08   ``ST_REG_SLVERR``      register access answered with slave error
0x09   ``ST_REG_TIMEOUT``     register access not answered within ``REG_TIMEOUT_CYCLES``
====== ====================== ===========================================================

Doorbell
--------

One command executes at a time, from the doorbell edge that starts it until its reply pulse
ends, so every reply has a pulse of its own. A rising edge of the synchronized doorbell while
idle starts a command. An edge during execution is held, one deep, and starts the next command
as soon as the current one's reply pulse has ended; an edge while one is already held is
counted as a doorbell overrun and otherwise ignored. A doorbell that is high when reset is
released counts as a rising edge.

Errors and their behaviour
--------------------------

=============================================== ==================================================
condition                                       behaviour
=============================================== ==================================================
unknown opcode                                  error reply with the command word; idle
bad sync, length beyond mailbox, wrong length   the same
preselection byte with no device                ``ST_REFUSED_DEVICE``; no SPI activity
channel at or beyond ``CFG.channels``           ``ST_REFUSED_CHANNEL``
run while streaming, stream while running       ``ST_REFUSED_BUSY``
staging or merge overflow                       whole records dropped, counted, gap flag, header
ring full                                       writer polls; records drop only at staging full
``rvalid`` with no read outstanding             counted, sticky state bit
full-scale or zero sample code                  saturates, over-range flag in the record
register access answered with ``slverr``        ``ST_REG_SLVERR``; the slave changed nothing
register access with no ``ready`` in time       transfer ended, ``ST_REG_TIMEOUT``; a late ``ready``
                                                is ignored
reset in operation                              every unit to its reset state; register port idle;
                                                next doorbell works
=============================================== ==================================================

Register master port
--------------------

The controller is the one master of the companions' register ports (APB style, fields in
:doc:`companions`, register port). Every field it drives comes from a register: ``write``
and ``addr`` from bits 31 and 11:0 of argument word 1, ``wdata`` from argument word 2, held
unchanged from the setup cycle to the end of the access phase. ``write``, ``addr`` and
``wdata`` mean nothing while ``sel`` is low. One 0x09 command is one transfer:

* the cycle after dispatch is the *setup* cycle: ``sel`` high, ``enable`` low;
* the access phase follows: ``sel`` and ``enable`` high. The controller looks at ``ready``
  (and with it ``rdata`` and ``slverr``) only in access cycles. The first access cycle with
  ``ready`` high ends the transfer;
* if ``ready`` is low in all of the first ``REG_TIMEOUT_CYCLES`` (64) access cycles, the
  transfer ends after the last of them, with ``ST_REG_TIMEOUT``;
* in the cycle after the transfer ends ``sel`` and ``enable`` are low; they stay low until
  the next 0x09 command, so there is never a second transfer open and a ``ready`` arriving
  late finds no access phase and is ignored. Then the reply is written as for every command.

::

   clk_i        _|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_
   state           D   S   A   A   A   R   D dispatch, S setup, A access, R reply
   reg_sel_o    _____|‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|_______
   reg_enable_o _________|‾‾‾‾‾‾‾‾‾‾‾|_______
   reg_ready_i  _________________|‾‾‾|_______   taken in the third access cycle
   reg_addr_o   xxxxxX===============Xxxxxxxx   held from setup to the end

Both error statuses are command errors (status word 6). Reset in operation drops ``sel`` and
``enable`` at once and abandons the transfer; no reply is written for it.

Unit interface: ``cedar_cmd_ctrl #(CFG, req_t, rsp_t, reg_req_t, reg_rsp_t)``
------------------------------------------------------------------------------

Inputs and outputs besides clock, reset, the memory master ``mem_req_o``/``mem_rsp_i`` and
the register master ``reg_req_o`` (``reg_req_t``)/``reg_rsp_i`` (``reg_rsp_t``):
``doorbell_i`` (synchronized); ``reply_irq_o``; SPI ``spi_start_o``, ``spi_frame_o[23:0]``,
``spi_busy_i``, ``spi_done_i``, ``spi_rdata_i[7:0]``; banks ``bank_wr_valid_o[NDP]``,
``bank_wr_o``, ``bank_busy_i[NDP][4]``, ``bank_applied_i[NDP]``, ``bank_applied_ts_i[NDP]``;
``run_o``; capture report ``capture_i``, ``capture_ts_i``, ``capture_run_i``; writer
``stream_start_o``, ``stream_blocks_o``, ``streaming_i``, ``flush_req_o``, ``flush_done_i``,
``ring_full_i``; ``merge_empty_i``; counter events ``sample_done_i[NDP]``,
``rec_emitted_i[NDP]``, ``drop_inc_i[2:0]``, ``block_exposed_i``, ``proto_err_i``.
