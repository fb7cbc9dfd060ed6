tb/cov/cedar_cov_spi.sv
