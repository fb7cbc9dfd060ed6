rtl/cedar_pkg.sv
rtl/cedar_ram_1r1w.sv
rtl/sim/fakeregfile_128x64.sv
tb/ram/ram_if.sv
tb/ram/tb_ram.sv
