// tb_top: top-level bench of cedar-daq. Two instances of the chip are built, one with the
// default configuration and one with a small, unusual one; +cfg=alt selects the second, and
// the other instance gets no clock. The environment's classes drive the selected chip's pins;
// the test is chosen with +test=<name> and the stimulus with +seed=N.
module tb_top;
  timeunit 1ns; timeprecision 1ps;

  localparam cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT;
  // Second configuration: 13 channels (the last datapath carries one), a two-block ring,
  // the smallest staging buffer and merge FIFOs, one outstanding read, fast SCLK, one-cycle
  // interrupts, a short long-pulse limit, other preselection bytes and another memory map.
  localparam cedar_pkg::cfg_t CFG_ALT = '{
      channels: 5'd13,
      sclk_div: 16'd8,
      mailbox_base: 24'h00_0100,
      reply_base: 24'h00_0000,
      ctrl_base: 24'h00_2000,
      ring_base: 24'h00_4000,
      ring_blocks: 9'd2,
      staging_depth: 11'd128,
      merge_fifo_depth: 4'd4,
      presel_adc: 8'h10,
      presel_clk: 8'h22,
      presel_dac: 8'h7F,
      poll_interval: 16'd17,
      irq_pulse_cycles: 8'd1,
      flush_timeout: 32'd0,
      long_pulse_limit: 16'd300,
      max_reads: 3'd1
  };
  localparam realtime CLK_PERIOD = 2.5ns;

  logic clk = 1'b0;
  logic use_alt;
  logic clk_default;
  logic clk_alt;

  always #(CLK_PERIOD / 2) clk = ~clk;

  initial use_alt = $test$plusargs("cfg=alt");
  assign clk_default = use_alt ? 1'b0 : clk;
  assign clk_alt = use_alt ? clk : 1'b0;

  top_pins_if pins (.clk(clk_default));
  cedar_mem_if mem (.clk_i(clk_default));
  cedar_spi_if spi (.clk_i(clk_default));
  top_pins_if pins_alt (.clk(clk_alt));
  cedar_mem_if mem_alt (.clk_i(clk_alt));
  cedar_spi_if spi_alt (.clk_i(clk_alt));

  cedar_daq #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk_default),
      .rst_ni         (pins.rst_n),
      .doorbell_i     (pins.doorbell),
      .reply_irq_o    (pins.reply_irq),
      .block_irq_o    (pins.block_irq),
      .sample_strobe_o(pins.sample_strobe),
      .sample_i       (pins.sample[cedar_pkg::SAMPLE_W*CFG.channels-1:0]),
      .mem_req_o      (mem.req),
      .mem_we_o       (mem.we),
      .mem_addr_o     (mem.addr),
      .mem_wdata_o    (mem.wdata),
      .mem_gnt_i      (mem.gnt),
      .mem_rvalid_i   (mem.rvalid),
      .mem_rdata_i    (mem.rdata),
      .spi_sclk_o     (spi.sclk),
      .spi_cs_no      (spi.cs_n),
      .spi_sdio_o     (spi.sdio_m),
      .spi_sdio_oe_o  (spi.sdio_oe),
      .spi_sdio_i     (spi.sdio_s)
  );

  cedar_daq #(
      .CFG(CFG_ALT)
  ) dut_alt (
      .clk_i          (clk_alt),
      .rst_ni         (pins_alt.rst_n),
      .doorbell_i     (pins_alt.doorbell),
      .reply_irq_o    (pins_alt.reply_irq),
      .block_irq_o    (pins_alt.block_irq),
      .sample_strobe_o(pins_alt.sample_strobe),
      .sample_i       (pins_alt.sample[cedar_pkg::SAMPLE_W*CFG_ALT.channels-1:0]),
      .mem_req_o      (mem_alt.req),
      .mem_we_o       (mem_alt.we),
      .mem_addr_o     (mem_alt.addr),
      .mem_wdata_o    (mem_alt.wdata),
      .mem_gnt_i      (mem_alt.gnt),
      .mem_rvalid_i   (mem_alt.rvalid),
      .mem_rdata_i    (mem_alt.rdata),
      .spi_sclk_o     (spi_alt.sclk),
      .spi_cs_no      (spi_alt.cs_n),
      .spi_sdio_o     (spi_alt.sdio_m),
      .spi_sdio_oe_o  (spi_alt.sdio_oe),
      .spi_sdio_i     (spi_alt.sdio_s)
  );

  // +rtl_asserts_off leaves only the bench's procedural checks (scoreboard, models, SRAM and
  // SPI part checks): it shows what the bench finds without the design's own assertions.
  initial begin
    if ($test$plusargs("rtl_asserts_off")) $assertoff;
  end

  // The unused instance sits in reset with its inputs idle.
  initial begin
    top_tb_pkg::top_tests tests;
    if ($test$plusargs("cfg=alt")) begin
      pins.rst_n = 1'b0;
      pins.doorbell = 1'b0;
      pins.sample = '0;
      mem.gnt = 1'b0;
      mem.rvalid = 1'b0;
      mem.rdata = '0;
      spi.sdio_s = 1'b1;
      tests = new(CFG_ALT, pins_alt, mem_alt, spi_alt);
    end else begin
      pins_alt.rst_n = 1'b0;
      pins_alt.doorbell = 1'b0;
      pins_alt.sample = '0;
      mem_alt.gnt = 1'b0;
      mem_alt.rvalid = 1'b0;
      mem_alt.rdata = '0;
      spi_alt.sdio_s = 1'b1;
      tests = new(CFG, pins, mem, spi);
    end
    tests.run();
    $finish;
  end
endmodule
