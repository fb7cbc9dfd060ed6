tb/cov/cedar_cov_top.sv
tb/cov/cedar_cov_cmd.sv
tb/cov/cedar_cov_spi.sv
tb/cov/cedar_cov_ts.sv
tb/cov/cedar_cov_dp.sv
tb/cov/cedar_cov_peak.sv
tb/cov/cedar_cov_merge.sv
tb/cov/cedar_cov_writer.sv
tb/cov/cedar_cov_arb.sv
tb/cov/cedar_cov_feed.sv
tb/cov/cedar_cov_reg.sv
