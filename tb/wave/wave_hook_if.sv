// wave_hook_if: what the bench takes from inside cedar_wave: the two ring-state registers
// behind STATUS bits 3:0. The bench takes from them only the cycle in which the readout
// releases a ring; every other use is a comparison against the model.
interface wave_hook_if (
    input logic clk
);
  logic [1:0] ring_state[2];
endinterface
