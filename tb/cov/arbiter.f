tb/cov/cedar_cov_arb.sv
