-f rtl/wave/synth.f
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeram7_256x256.sv
