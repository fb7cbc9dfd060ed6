// tb_writer_ring256: the writer bench with the largest ring, 256 blocks (tb_writer_pkg, built
// with WRITER_RING256_CFG defined).
module tb_writer_ring256;
  tb_writer u_bench ();
endmodule
