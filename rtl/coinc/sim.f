-f rtl/coinc/synth.f
rtl/sim/fakeregfile_128x64.sv
