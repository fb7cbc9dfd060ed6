SPI master
==========

One 24-bit frame per ``spi`` command to one of three front-end parts (ADCs, clock manager,
offset DAC) on a single bidirectional SDIO line, as in the reference thesis (section 4.2,
control of the card): preselection byte, instruction byte, data byte, MSB first.

============ ================================================================
frame bits   meaning
============ ================================================================
23:16        preselection byte (``presel_adc``, ``presel_clk`` or ``presel_dac``)
15           R/W: 1 read, 0 write
14:8         register address
7:0          data (write); don't care, sent as driven by the master's frame,
             on a read only the first 16 bits are driven
============ ================================================================

Mode 0: SCLK idles low; the master changes SDIO after falling edges and the part samples on
rising edges. ``H = sclk_div / 2`` cycles is the half period; SCLK = ``clk / sclk_div``
(4 MHz by default).

Timing, in half periods from the falling edge of ``spi_cs_no`` (t = 0):

* t = 0: ``spi_cs_no`` falls; the master drives bit 23 (``spi_sdio_oe_o`` = 1).
  Chip-select setup to the first rising edge is one half period.
* rising edge ``k`` (k = 0 .. 23) at t = 2k+1; falling edge ``k`` at t = 2k+2.
* the master drives bit ``23-k`` from falling edge ``k-1`` (or t = 0) to falling edge ``k``.
* write: the master drives all 24 bits.
* read: the master drives bits 23..8. At falling edge 15 (t = 32) it releases SDIO
  (``spi_sdio_oe_o`` = 0). The part drives the data byte from that falling edge on; the
  half period up to rising edge 16 (t = 33) is the turnaround. The master takes data bit
  ``23-k`` from the synchronized SDIO ``SYNC_STAGES`` cycles after rising edge ``k``, which
  is the value the pin had at that rising edge; this needs ``H > SYNC_STAGES + 1``, which the
  legal ``sclk_div`` range guarantees.
* after falling edge 23 (t = 48) SCLK stays low; ``spi_cs_no`` rises at t = 49
  (chip-select hold, one half period), and stays high at least one half period before any
  next frame.
* ``spi_sdio_oe_o`` is 1 only while the master drives a frame bit; outside frames and in the
  read data phase SDIO is released.

::

   cs_n  ‾‾|____________________________ ... ____________________|‾‾‾
   sclk  ____|‾|_|‾|_ ... _|‾|_|‾|_|‾|_ ... _|‾|_|‾|____________________
   sdio     <23><22>  ...  <9 ><8 >|<7 ><6 > ...  <0 >
   oe    __|‾‾‾‾‾‾‾‾‾‾ ... ‾‾‾‾‾‾‾‾|____________ ... _____________________  (read)
                                   ^ falling edge 15: release, turnaround

Interface: ``cedar_spi_master #(CFG)``: ``start_i`` (pulse, while not ``busy_o``),
``frame_i[23:0]``, ``busy_o``, ``done_o`` (pulse after chip select has risen),
``rdata_o[7:0]`` (valid with ``done_o`` for a read), pins ``sclk_o``, ``cs_no``, ``sdio_o``,
``sdio_oe_o``, and ``sdio_sync_i`` (SDIO after the top-level ``cedar_sync``). The read bit
of the frame selects the read sequence. All pin outputs come from registers.
