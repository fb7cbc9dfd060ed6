// wave_pins_if: the pins of cedar_wave a bench drives and watches besides the register and
// memory ports: reset, the sample strobe, the sample bus (all MAX_CHANNELS words; the block
// takes the first channels), the external trigger and the interrupt.
interface wave_pins_if (
    input logic clk
);
  logic                                                   rst_n;
  logic                                                   sample_strobe;
  logic [cedar_pkg::SAMPLE_W*cedar_pkg::MAX_CHANNELS-1:0] sample;
  logic                                                   trigger;
  logic                                                   block_irq;
endinterface
