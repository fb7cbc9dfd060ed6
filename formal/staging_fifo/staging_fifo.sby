# Staging FIFO: level and full/empty flags against an independent count, writes while full
# and pops while empty ignored; depth 128, RAM macros black boxes. Unbounded (ABC PDR).
[tasks]
prove

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --ignore-assertions --blackboxed-module fakeregfile_128x64 cedar_pkg.sv fakeregfile_128x64_bb.sv cedar_ram_1r1w.sv cedar_staging_fifo.sv fv_staging_fifo_dut.sv --top fv_staging_fifo_dut
read_slang cedar_pkg.sv fv_staging_fifo.sv --top fv_staging_fifo
hierarchy -top fv_staging_fifo
cutpoint -blackbox
prep -top fv_staging_fifo

[files]
rtl/cedar_pkg.sv
rtl/macros/fakeregfile_128x64_bb.sv
rtl/cedar_ram_1r1w.sv
rtl/cedar_staging_fifo.sv
formal/staging_fifo/fv_staging_fifo_dut.sv
formal/staging_fifo/fv_staging_fifo.sv
