-f rtl/coinc/sim.f
+incdir+tb/common
+incdir+tb/coinc
-CFLAGS -DCCM_NO_MAIN
tb/common/cedar_rng_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_reg_if.sv
tb/common/cedar_tb_pkg.sv
tb/coinc/coinc_pins_if.sv
tb/coinc/tb_coinc_pkg.sv
tb/coinc/tb_coinc.sv
model/cedar_block_model.c
model/dpi/cedar_block_dpi.c
model/cedar_coinc_model.c
model/dpi/cedar_coinc_dpi.c
model/tools/cedar_coinc_selftest.c
