// tb_writer_words_max: the word-stream writer bench at the extremes of the writer's settings
// (tb_writer_words_pkg built with WORDS_MAX_CFG defined).
module tb_writer_words_max;
  tb_writer_words u_bench ();
endmodule
