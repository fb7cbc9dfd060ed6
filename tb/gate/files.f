-f tb/gate/rtl.f
+incdir+tb/common
+incdir+tb/top
tb/common/cedar_rng_pkg.sv
tb/common/cedar_reg_if.sv
tb/common/cedar_reg_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_spi_if.sv
tb/common/cedar_tb_pkg.sv
tb/common/cedar_spi_pkg.sv
tb/top/top_pins_if.sv
tb/top/top_tb_pkg.sv
tb/gate/tb_gate.sv
model/cedar_dp_model.c
model/cedar_block_model.c
model/cedar_cmd_model.c
model/dpi/cedar_dp_dpi.c
model/dpi/cedar_block_dpi.c
model/dpi/cedar_cmd_dpi.c
