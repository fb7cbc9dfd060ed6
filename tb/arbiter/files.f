rtl/cedar_pkg.sv
rtl/cedar_mem_arbiter.sv
+incdir+tb/common
tb/common/cedar_rng_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_tb_pkg.sv
model/cedar_block_model.c
model/dpi/cedar_block_dpi.c
tb/arbiter/arb_bench.sv
tb/arbiter/tb_arbiter.sv
-f tb/cov/arbiter.f
