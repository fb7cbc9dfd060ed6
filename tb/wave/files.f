-f rtl/wave/sim.f
+incdir+tb/common
+incdir+tb/wave
-CFLAGS -DCWM_NO_MAIN
tb/common/cedar_rng_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_reg_if.sv
tb/common/cedar_tb_pkg.sv
tb/common/cedar_reg_master_pkg.sv
tb/wave/wave_pins_if.sv
tb/wave/wave_hook_if.sv
tb/wave/wave_tb_pkg.sv
tb/wave/tb_wave.sv
model/cedar_block_model.c
model/dpi/cedar_block_dpi.c
model/cedar_wave_model.c
model/dpi/cedar_wave_dpi.c
model/tools/cedar_wave_selftest.c
