// tb_tsync_sys: cedar_daq and cedar_tsync with one reset, cedar_daq's sample_strobe_o driving
// cedar_tsync's sample_strobe_i, each on its own SRAM model. Checks the timestamp rule every
// sample period and that the time-correlation records map each cedar_daq record's timestamp
// to the mission time of its sample.
module tb_tsync_sys;
  timeunit 1ns; timeprecision 1ps;

  localparam cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  top_pins_if pins (.clk(clk));
  cedar_mem_if mem (.clk_i(clk));
  cedar_spi_if spi (.clk_i(clk));
  tsync_if tif (.clk_i(clk));
  cedar_mem_if tmem (.clk_i(clk));
  // The test sends no register-access command: cedar_daq's register master sees a port that
  // never answers, and the top-level environment's register-file slave models sit on idle
  // ports of their own.
  localparam int unsigned REG_BLOCKS = 3;
  cedar_reg_if daq_regs[REG_BLOCKS] (.clk_i(clk));
  cedar_pkg::reg_req_t daq_reg_req;
  cedar_pkg::reg_rsp_t daq_reg_rsp;
  assign daq_reg_rsp = '0;
  for (genvar block = 0; block < REG_BLOCKS; block++) begin : gen_idle_regs
    assign daq_regs[block].sel = 1'b0;
    assign daq_regs[block].enable = 1'b0;
    assign daq_regs[block].write = 1'b0;
    assign daq_regs[block].addr = '0;
    assign daq_regs[block].wdata = '0;
  end

  cedar_daq #(
      .CFG(CFG)
  ) dut (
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
      .reg_sel_o      (daq_reg_req.sel),
      .reg_enable_o   (daq_reg_req.enable),
      .reg_write_o    (daq_reg_req.write),
      .reg_addr_o     (daq_reg_req.addr),
      .reg_wdata_o    (daq_reg_req.wdata),
      .reg_ready_i    (daq_reg_rsp.ready),
      .reg_rdata_i    (daq_reg_rsp.rdata),
      .reg_slverr_i   (daq_reg_rsp.slverr)
  );

  cedar_pkg::mem_req_t tsync_req;
  cedar_pkg::mem_rsp_t tsync_rsp;

  cedar_tsync #(
      .CFG      (tb_tsync_pkg::TB_CFG),
      .req_t    (cedar_pkg::mem_req_t),
      .rsp_t    (cedar_pkg::mem_rsp_t),
      .reg_req_t(cedar_pkg::reg_req_t),
      .reg_rsp_t(cedar_pkg::reg_rsp_t)
  ) u_tsync (
      .clk_i          (clk),
      .rst_ni         (pins.rst_n),
      .time_pulse_i   (tif.time_pulse),
      .sample_strobe_i(pins.sample_strobe),
      .reg_req_i      (tif.reg_req),
      .reg_rsp_o      (tif.reg_rsp),
      .mem_req_o      (tsync_req),
      .mem_rsp_i      (tsync_rsp),
      .irq_o          (tif.irq),
      .mission_time_o (tif.mission_time)
  );

  assign tif.rst_n = pins.rst_n;
  assign tif.sample_strobe = pins.sample_strobe;
  assign tif.rst_sync_n = u_tsync.rst_sync_n;
  assign tif.rec_valid = u_tsync.rec_valid;
  assign tif.rec_ready = u_tsync.rec_ready;
  assign tmem.req = tsync_req.req;
  assign tmem.we = tsync_req.we;
  assign tmem.addr = tsync_req.addr;
  assign tmem.wdata = tsync_req.wdata;
  assign tsync_rsp.gnt = tmem.gnt;
  assign tsync_rsp.rvalid = tmem.rvalid;
  assign tsync_rsp.rdata = tmem.rdata;

  // Timestamps of both blocks in every strobe cycle, watched inside each.
  cedar_pkg::timestamp_t daq_timestamp;
  cedar_pkg::timestamp_t tsync_timestamp;
  assign daq_timestamp   = dut.timestamp;
  assign tsync_timestamp = u_tsync.timestamp;

  initial begin
    tsync_sys_pkg::tsync_sys_test test;
    test = new(CFG, pins, mem, spi, daq_regs[0], daq_regs[1], daq_regs[2], tif, tmem);
    fork
      forever begin
        @(posedge clk);
        test.on_edge(daq_timestamp, tsync_timestamp);
      end
    join_none
    test.run();
    $display("TEST PASSED");
    $finish;
  end
endmodule
