// tb_writer_words: cedar_block_writer alone, as a companion block uses it: its word stream
// with record boundaries driven directly (records of 1 to 133 words, random drops and
// timestamps), its memory master on the SRAM model, the block consumer; expected blocks from
// the C block packer model.
module tb_writer_words;
  import cedar_pkg::*;
  import cedar_tb_pkg::*;
  import tb_writer_words_pkg::*;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  words_if wif (.clk_i(clk));
  cedar_mem_if port_if (.clk_i(clk));

  mem_req_t writer_req;
  mem_rsp_t writer_rsp;

  cedar_block_writer #(
      .WCFG (WORDS_CFG),
      .req_t(mem_req_t),
      .rsp_t(mem_rsp_t)
  ) u_writer (
      .clk_i          (clk),
      .rst_ni         (wif.rst_n),
      .rec_valid_i    (wif.rec_valid),
      .rec_word_i     (wif.rec_word),
      .rec_first_i    (wif.rec_first),
      .rec_len_i      (wif.rec_len),
      .rec_ts_i       (wif.rec_ts),
      .rec_drops_i    (wif.rec_drops),
      .rec_ready_o    (wif.rec_ready),
      .timestamp_i    (wif.timestamp),
      .strobe_i       (wif.strobe),
      .stream_start_i (1'b0),
      .stream_blocks_i(32'd0),
      .flush_req_i    (wif.flush_req),
      .flush_done_o   (wif.flush_done),
      .streaming_o    (wif.streaming),
      .ring_full_o    (wif.ring_full),
      .block_exposed_o(wif.block_exposed),
      .block_irq_o    (wif.block_irq),
      .mem_req_o      (writer_req),
      .mem_rsp_i      (writer_rsp)
  );

  assign wif.wr_request = writer_req;
  assign wif.wr_gnt = writer_rsp.gnt;

  assign port_if.req = writer_req.req;
  assign port_if.we = writer_req.we;
  assign port_if.addr = writer_req.addr;
  assign port_if.wdata = writer_req.wdata;
  assign writer_rsp.gnt = port_if.gnt;
  assign writer_rsp.rvalid = port_if.rvalid;
  assign writer_rsp.rdata = port_if.rdata;

  initial begin
    int unsigned seed;
    string test_name;
    words_env env;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    env = new(wif, port_if, seed);
    env.run_test(test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
