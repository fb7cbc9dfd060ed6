// top_pins_if: the cedar-daq pins the top-level bench drives and watches besides the memory
// port and the SPI pins: reset, doorbell, interrupts, sample strobe and the sample bus (all
// MAX_CHANNELS words; the chip takes the first CFG.channels).
interface top_pins_if (
    input logic clk
);
  logic                                                   rst_n;
  logic                                                   doorbell;
  logic                                                   reply_irq;
  logic                                                   block_irq;
  logic                                                   sample_strobe;
  logic [cedar_pkg::SAMPLE_W*cedar_pkg::MAX_CHANNELS-1:0] sample;
endinterface
