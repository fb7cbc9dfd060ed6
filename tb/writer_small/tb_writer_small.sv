// tb_writer_small: the writer bench in its smallest configuration (tb_writer_pkg, built with
// WRITER_SMALL_CFG defined).
module tb_writer_small;
  tb_writer u_bench ();
endmodule
