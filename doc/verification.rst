Targets and test plan
=====================

Targets
-------

The figures come from the requirements. Each names the make target that measures it.

==================================== ========================================== ===================
target                               figure                                     measured by
==================================== ========================================== ===================
sample rate                          16 channels at 100 MS/s, zero dropped      ``make test``
                                     samples                                    (top-level full-rate
                                                                                test, datapath
                                                                                throughput test)
filter and peak results              bit-exact with the C model, every record   ``make test``
C filter against SciPy lfilter       within ``8/k1 + 8/k2`` integer units       ``make test``
                                     (:doc:`datapath`)                          (SciPy cross-check)
peak resolution                      12 effective bits, 4 to 16000 codes        ``make test``
                                                                                (amplitude sweep)
block writer                         one word per cycle with grant always high; ``make test``
                                     order kept, no partial block exposed under
                                     random grant withholding
SCLK                                 clk / sclk_div, 4 MHz by default           ``make test``
                                                                                (SPI tests)
clock                                400 MHz on ASAP7, no negative setup or     ``make pnr``
                                     hold slack at WC and BC, delays on all     (not yet run)
                                     ports
CI                                   lint, test, elab within 10 minutes         ``.ci/run``
==================================== ========================================== ===================

``make synth-timing`` gives an early view of the clock target: the layout flow's synthesis and
a setup check of its netlist at the slow corner, with an ideal clock and no wires. It is no
substitute for ``make pnr``.

Reference models
----------------

The C reference model (``model/``) is written from this specification alone: baseline
tracker, IIR sections and peak detector (per channel, sample by sample), block packer
(records and drop events in, blocks with headers and CRCs out), and command decoder (mailbox
image in, reply words, status and side effects out). The testbenches call it over DPI-C; a
small C driver runs the datapath model stand-alone, C selftests check the datapath and
block-packer models against worked examples, and the SciPy cross-check drives the datapath
model from Python.

Testbench parts
---------------

* SRAM model: withholds grant at random (probability and burst length per test), varies read
  latency, answers reads in order, records every committed write with its cycle, and checks the
  protocol (request fields stable while waiting, no unknown request).
* Payload-computer model: writes the mailbox by backdoor, rings the doorbell, waits for
  ``reply_irq_o``, checks the reply, watches the producer index, reads and checks each exposed
  block, writes the consumer index after a random delay.
* SPI part models: register files for the ADCs, clock manager and offset DAC, each answering
  its own preselection byte, checking bit count, chip-select framing and mode 0, driving SDIO
  only in the read data phase, and flagging contention or a frame to a byte with no device.
* Pulse source: DC baseline, pulse shapes of both polarities, noise, over-range codes,
  per-channel rates up to one pulse every few samples.

Directed corner cases
---------------------

* simultaneous pulses on all four channels of one datapath;
* a coefficient change in the middle of a pulse;
* a SPI read with the SDIO turnaround after the instruction byte;
* grant withheld until the staging buffer fills (whole-record drops, gap flag, header drop
  flag and count);
* ring full with a slow consumer;
* stream for N blocks and until stop; stop with a partial block (padded);
* unknown opcode, bad sync, length too long and wrong for the opcode, each followed by a good
  command;
* refused preselection byte (no pin activity), refused channel, refused run/stream;
* doorbell during execution and overrun;
* over-range codes 0 and 16383; long pulse;
* reset in operation; random initial state.

Cover points
------------

==================================== ===============================================
cover point                          where
==================================== ===============================================
every opcode, every status code      command controller unit test, top level
each block close reason              block writer unit test
ring full entered and left           block writer unit test, top level
drop at each drop point              record path unit test, top level
gap FIFO full                        record path unit test
coefficient switch in each stage     datapath unit test
peak detector IDLE/ARMED/LONG,       datapath unit test
every transition
SPI read and write to each part      SPI unit test, top level
arbiter conflict, read limit reached arbiter unit test
stray rvalid                         arbiter unit test
==================================== ===============================================
