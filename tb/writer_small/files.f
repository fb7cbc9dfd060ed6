+define+WRITER_SMALL_CFG
rtl/cedar_pkg.sv
rtl/cedar_ram_1r1w.sv
rtl/sim/fakeregfile_128x64.sv
rtl/cedar_record_merge.sv
rtl/cedar_staging_fifo.sv
rtl/cedar_record_feed.sv
rtl/cedar_block_writer.sv
rtl/cedar_mem_arbiter.sv
+incdir+tb/common
+incdir+tb/writer
tb/common/cedar_rng_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_tb_pkg.sv
tb/writer/writer_if.sv
tb/writer/tb_writer_pkg.sv
tb/writer/tb_writer.sv
model/cedar_block_model.c
model/dpi/cedar_block_dpi.c
tb/writer_small/tb_writer_small.sv
-f tb/cov/writer.f
