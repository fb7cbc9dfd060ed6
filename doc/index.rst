cedar-daq specification
=======================

cedar-daq is the digital part of the readout chip of a spacecraft radiation monitor's pulse
digitizer. It takes up to 16 channels of 14-bit samples at 100 MS/s, removes each channel's
baseline, filters it with two one-pole IIR sections, finds pulse peaks, and packs one event
record per pulse into 1024-word blocks in external SRAM. Flight software commands it through
a mailbox in the same SRAM and a doorbell pin; a SPI master configures the front-end parts.

Its function follows the generic data-acquisition system of C. Santos Buendía, "Desarrollo de
un sistema de toma de datos genérico con aplicación al campo de la física nuclear" (master's
thesis, Universidad Autónoma de Madrid, 2013), cited below as *the reference thesis*.

.. toctree::
   :maxdepth: 2

   overview
   datapath
   records
   commands
   spi
   companions
   wave
   coinc
   tsync
   tmr_store
   verification

Conventions
-----------

* One clock, ``clk_i``, 400 MHz. A *cycle* is one ``clk_i`` period (2.5 ns). A *sample period*
  is four cycles (10 ns).
* Word addresses are 24-bit addresses of 32-bit words.
* ``Qm.f`` is a fixed-point format with ``m`` integer bits (including the sign for signed
  formats) and ``f`` fractional bits. ``>>>`` is an arithmetic right shift (floor division by a
  power of two). ``sat_N(v)`` clamps ``v`` to the range of a signed ``N``-bit number.
* Every constant named here in capitals is defined in the shared package ``cedar_pkg``.
