rtl/cedar_pkg.sv
rtl/cedar_block_writer.sv
+incdir+tb/common
+incdir+tb/writer_words
tb/common/cedar_rng_pkg.sv
tb/common/cedar_mem_if.sv
tb/common/cedar_tb_pkg.sv
tb/writer_words/words_if.sv
tb/writer_words/tb_writer_words_pkg.sv
tb/writer_words/tb_writer_words.sv
model/cedar_block_model.c
model/dpi/cedar_block_dpi.c
-f tb/cov/writer_words.f
