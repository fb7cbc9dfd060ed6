// tb_gate: one top-level test on cedar_daq's synthesized netlist (default configuration, the
// only one the netlist was built for), with tb/top's environment, models and scoreboard. The
// bench's pin assertions and counter presets reach into the RTL hierarchy, so they are not
// attached here; the scoreboard, SRAM, SPI part and register models check as in tb_top.
module tb_gate;
  timeunit 1ns; timeprecision 1ps;

  localparam cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT;
  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned REG_BLOCKS = 3;

  logic clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  top_pins_if pins (.clk(clk));
  cedar_mem_if mem (.clk_i(clk));
  cedar_spi_if spi (.clk_i(clk));
  cedar_reg_if regs[REG_BLOCKS] (.clk_i(clk));

  cedar_pkg::reg_req_t reg_req;
  cedar_pkg::reg_rsp_t reg_rsp;
  cedar_pkg::reg_req_t blk_req [REG_BLOCKS];
  cedar_pkg::reg_rsp_t blk_rsp [REG_BLOCKS];

  cedar_daq dut (
      .clk_i          (clk),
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
      .spi_sdio_i     (spi.sdio_s),
      .reg_sel_o      (reg_req.sel),
      .reg_enable_o   (reg_req.enable),
      .reg_write_o    (reg_req.write),
      .reg_addr_o     (reg_req.addr),
      .reg_wdata_o    (reg_req.wdata),
      .reg_ready_i    (reg_rsp.ready),
      .reg_rdata_i    (reg_rsp.rdata),
      .reg_slverr_i   (reg_rsp.slverr)
  );

  cedar_reg_decoder #(
      .BLOCKS   (REG_BLOCKS),
      .reg_req_t(cedar_pkg::reg_req_t),
      .reg_rsp_t(cedar_pkg::reg_rsp_t)
  ) u_reg_decoder (
      .clk_i    (clk),
      .rst_ni   (pins.rst_n),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .blk_req_o(blk_req),
      .blk_rsp_i(blk_rsp)
  );

  for (genvar block = 0; block < REG_BLOCKS; block++) begin : gen_reg
    assign regs[block].sel = blk_req[block].sel;
    assign regs[block].enable = blk_req[block].enable;
    assign regs[block].write = blk_req[block].write;
    assign regs[block].addr = blk_req[block].addr;
    assign regs[block].wdata = blk_req[block].wdata;
    assign blk_rsp[block].ready = regs[block].ready;
    assign blk_rsp[block].rdata = regs[block].rdata;
    assign blk_rsp[block].slverr = regs[block].slverr;
  end

  // Tests that preset counters through the RTL hierarchy cannot run on a netlist.
  always @(negedge clk) begin
    if (top_tb_pkg::preset_queue.size() != 0) begin
      $error("tb_gate: this test presets counters, which a netlist does not allow");
      $finish;
    end
  end

  initial begin
    top_tb_pkg::top_tests tests;
    tests = new(CFG, pins, mem, spi, regs[0], regs[1], regs[2]);
    tests.run();
    $finish;
  end
endmodule
