+incdir+tb/common
rtl/cedar_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_spi_master.sv
rtl/cedar_cmd_ctrl.sv
tb/common/cedar_rng_pkg.sv
tb/common/cedar_reg_if.sv
tb/common/cedar_reg_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_tb_pkg.sv
tb/common/cedar_spi_if.sv
tb/common/cedar_spi_pkg.sv
tb/cmd/cmd_env_if.sv
tb/cmd/tb_cmd.sv
model/cedar_block_model.c
model/dpi/cedar_block_dpi.c
model/cedar_cmd_model.c
model/dpi/cedar_cmd_dpi.c
-f tb/cov/cmd.f
