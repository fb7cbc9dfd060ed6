rtl/cedar_pkg.sv
rtl/cedar_dp_sideband.sv
rtl/cedar_baseline.sv
rtl/cedar_iir_section.sv
rtl/cedar_peak_detect.sv
rtl/cedar_channel_dp.sv
+incdir+tb/dp
tb/common/cedar_rng_pkg.sv
tb/dp/dp_if.sv
tb/dp/cedar_dp_dpi_pkg.sv
tb/dp/tb_dp_pkg.sv
tb/dp/tb_dp.sv
model/cedar_dp_model.c
model/dpi/cedar_dp_dpi.c
-f tb/cov/dp.f
