# SPI master: read data phase output enable and 24-period frames, unbounded (ABC PDR).
[tasks]
prove

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --ignore-assertions cedar_pkg.sv cedar_spi_master.sv fv_spi_master_dut.sv --top fv_spi_master_dut
read_slang cedar_pkg.sv fv_spi_master.sv --top fv_spi_master
prep -top fv_spi_master

[files]
rtl/cedar_pkg.sv
rtl/cedar_spi_master.sv
formal/spi_master/fv_spi_master_dut.sv
formal/spi_master/fv_spi_master.sv
