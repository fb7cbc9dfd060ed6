+incdir+tb/common
rtl/cedar_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_spi_master.sv
tb/common/cedar_rng_pkg.sv
tb/common/cedar_spi_if.sv
tb/common/cedar_spi_pkg.sv
tb/spi/spi_ctl_if.sv
tb/spi/tb_spi.sv
-f tb/cov/spi.f
