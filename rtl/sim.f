-f rtl/synth.f
rtl/sim/fakeregfile_128x64.sv
