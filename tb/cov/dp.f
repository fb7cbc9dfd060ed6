tb/cov/cedar_cov_dp.sv
tb/cov/cedar_cov_peak.sv
