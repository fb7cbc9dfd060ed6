tb/cov/cedar_cov_writer.sv
