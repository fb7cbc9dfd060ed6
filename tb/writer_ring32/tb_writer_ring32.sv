// tb_writer_ring32: the writer bench with a 32-block ring (tb_writer_pkg, built with
// WRITER_RING32_CFG defined).
module tb_writer_ring32;
  tb_writer u_bench ();
endmodule
