-f rtl/tmr/sim.f
+incdir+tb/common
+incdir+tb/tmr
tb/common/cedar_rng_pkg.sv
tb/tmr/tb_tmr_pkg.sv
tb/tmr/tmr_harness.sv
tb/tmr/tb_tmr.sv
model/cedar_tmr_model.c
model/dpi/cedar_tmr_dpi.c
