tb/cov/cedar_cov_cmd.sv
tb/cov/cedar_cov_spi.sv
