rtl/cedar_pkg.sv
rtl/cedar_reg_decoder.sv
rtl/sim/fakeregfile_128x64.sv
