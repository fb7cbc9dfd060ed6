tb/cov/cedar_cov_merge.sv
tb/cov/cedar_cov_writer.sv
tb/cov/cedar_cov_arb.sv
tb/cov/cedar_cov_feed.sv
