-f rtl/sim.f
-f rtl/wave/sim.f
+incdir+tb/common
+incdir+tb/top
+incdir+tb/wave
+incdir+tb/wave_sys
-CFLAGS -DCWM_NO_MAIN
tb/common/cedar_rng_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_spi_if.sv
tb/common/cedar_reg_if.sv
tb/common/cedar_tb_pkg.sv
tb/common/cedar_spi_pkg.sv
tb/common/cedar_reg_pkg.sv
tb/common/cedar_reg_master_pkg.sv
tb/top/top_pins_if.sv
tb/top/top_tb_pkg.sv
tb/top/cedar_daq_checks.sv
tb/top/cedar_daq_bind.sv
tb/wave/wave_pins_if.sv
tb/wave/wave_hook_if.sv
tb/wave/wave_tb_pkg.sv
tb/wave_sys/wave_sys_pkg.sv
tb/wave_sys/tb_wave_sys.sv
model/cedar_dp_model.c
model/cedar_block_model.c
model/cedar_cmd_model.c
model/dpi/cedar_dp_dpi.c
model/dpi/cedar_block_dpi.c
model/dpi/cedar_cmd_dpi.c
model/cedar_wave_model.c
model/dpi/cedar_wave_dpi.c
model/tools/cedar_wave_selftest.c
