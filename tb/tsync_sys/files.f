-f rtl/sim.f
-f rtl/tsync/synth.f
+incdir+tb/common
+incdir+tb/top
+incdir+tb/tsync
+incdir+tb/tsync_sys
tb/common/cedar_rng_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_spi_if.sv
tb/common/cedar_tb_pkg.sv
tb/common/cedar_spi_pkg.sv
tb/top/top_pins_if.sv
tb/top/top_tb_pkg.sv
tb/tsync/tsync_if.sv
tb/tsync/tb_tsync_pkg.sv
tb/tsync_sys/tsync_sys_pkg.sv
tb/tsync_sys/tb_tsync_sys.sv
model/cedar_dp_model.c
model/cedar_block_model.c
model/cedar_cmd_model.c
model/cedar_tsync_model.c
model/dpi/cedar_dp_dpi.c
model/dpi/cedar_block_dpi.c
model/dpi/cedar_cmd_dpi.c
model/dpi/cedar_tsync_dpi.c
