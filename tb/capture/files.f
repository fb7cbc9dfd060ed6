rtl/cedar_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_reset_sync.sv
rtl/cedar_strobe_gen.sv
rtl/cedar_sample_capture.sv
tb/capture/capture_check.sv
tb/capture/tb_capture.sv
-f tb/cov/capture.f
