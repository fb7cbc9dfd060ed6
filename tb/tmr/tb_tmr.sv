// tb_tmr: bench of cedar_tmr_store. Four configurations, each in its own harness; +cfg=<name>
// selects the one that runs (default, small, full, one) and +test=<name> its test.
module tb_tmr;

  import cedar_tmr_pkg::*;

  // A reset image with every word different.
  function automatic tmr_cfg_t make_cfg(int unsigned words, int unsigned interval,
                                        logic [31:0] seed);
    tmr_cfg_t cfg = TMR_CFG_DEFAULT;
    cfg.words = 8'(words);
    cfg.scrub_interval_reset = 24'(interval);
    for (int word = 0; word < MAX_WORDS; word++) begin
      cfg.reset_image[word] = seed == 0 ? 32'h0 : (seed * 32'(word + 1)) ^ (32'(word) << 24);
    end
    return cfg;
  endfunction

  localparam tmr_cfg_t CFG_SMALL = make_cfg(5, 2, 32'h9E37_79B9);
  localparam tmr_cfg_t CFG_FULL = make_cfg(128, 1, 32'h85EB_CA6B);
  localparam tmr_cfg_t CFG_ONE = make_cfg(1, 3, 32'hA5A5_5A5A);

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  tmr_harness #(
      .CFG     (TMR_CFG_DEFAULT),
      .CFG_NAME("default")
  ) u_default (
      .clk(clk)
  );

  tmr_harness #(
      .CFG     (CFG_SMALL),
      .CFG_NAME("small")
  ) u_small (
      .clk(clk)
  );

  tmr_harness #(
      .CFG     (CFG_FULL),
      .CFG_NAME("full")
  ) u_full (
      .clk(clk)
  );

  tmr_harness #(
      .CFG     (CFG_ONE),
      .CFG_NAME("one")
  ) u_one (
      .clk(clk)
  );

endmodule
