tb/cov/cedar_cov_ts.sv
