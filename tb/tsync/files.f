-f rtl/tsync/synth.f
+incdir+tb/common
+incdir+tb/tsync
tb/common/cedar_rng_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_tb_pkg.sv
tb/tsync/tsync_if.sv
tb/tsync/tb_tsync_pkg.sv
tb/tsync/tb_tsync.sv
model/cedar_block_model.c
model/dpi/cedar_block_dpi.c
model/cedar_tsync_model.c
model/dpi/cedar_tsync_dpi.c
