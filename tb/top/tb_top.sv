// tb_top: top-level bench of cedar-daq. Four instances of the chip are built: the default
// configuration and three unusual ones; +cfg=alt|one|five selects one of those, and the other
// instances get no clock. The environment's classes drive the selected chip's pins; the test
// is chosen with +test=<name> and the stimulus with +seed=N. Each chip's register master
// port goes through a cedar_reg_decoder to REG_BLOCKS register-file slave models.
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
  // Third configuration: one channel (three empty slots in the only datapath), a flush
  // timeout, a long interrupt pulse, a deeper staging buffer, two outstanding reads and a
  // memory map of its own.
  localparam cedar_pkg::cfg_t CFG_ONE = '{
      channels: 5'd1,
      sclk_div: 16'd12,
      mailbox_base: 24'h00_0200,
      reply_base: 24'h00_0220,
      ctrl_base: 24'h00_0240,
      ring_base: 24'h01_0000,
      ring_blocks: 9'd4,
      staging_depth: 11'd512,
      merge_fifo_depth: 4'd8,
      presel_adc: 8'h80,
      presel_clk: 8'h84,
      presel_dac: 8'h85,
      poll_interval: 16'd64,
      irq_pulse_cycles: 8'd255,
      flush_timeout: 32'd1500,
      long_pulse_limit: 16'd700,
      max_reads: 3'd2
  };
  // Fourth configuration: five channels (a second datapath with one), a ring of 64 blocks, a
  // short poll interval, a one-cycle interrupt pulse with four outstanding reads (so that a
  // held bank write reaches the controller while the bank is still busy), other preselection
  // bytes and a high ring base.
  localparam cedar_pkg::cfg_t CFG_FIVE = '{
      channels: 5'd5,
      sclk_div: 16'd20,
      mailbox_base: 24'h00_0800,
      reply_base: 24'h00_0810,
      ctrl_base: 24'h00_0830,
      ring_base: 24'h10_0000,
      ring_blocks: 9'd64,
      staging_depth: 11'd256,
      merge_fifo_depth: 4'd8,
      presel_adc: 8'h21,
      presel_clk: 8'h42,
      presel_dac: 8'h63,
      poll_interval: 16'd100,
      irq_pulse_cycles: 8'd1,
      flush_timeout: 32'd0,
      long_pulse_limit: 16'd2000,
      max_reads: 3'd4
  };
  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned REG_BLOCKS = 3;

  typedef enum int {
    SEL_DEFAULT,
    SEL_ALT,
    SEL_ONE,
    SEL_FIVE
  } cfg_sel_e;

  logic clk = 1'b0;
  cfg_sel_e selected;
  logic clk_default;
  logic clk_alt;
  logic clk_one;
  logic clk_five;

  always #(CLK_PERIOD / 2) clk = ~clk;

  initial begin
    if ($test$plusargs("cfg=alt")) selected = SEL_ALT;
    else if ($test$plusargs("cfg=one")) selected = SEL_ONE;
    else if ($test$plusargs("cfg=five")) selected = SEL_FIVE;
    else selected = SEL_DEFAULT;
  end
  assign clk_default = selected == SEL_DEFAULT ? clk : 1'b0;
  assign clk_alt = selected == SEL_ALT ? clk : 1'b0;
  assign clk_one = selected == SEL_ONE ? clk : 1'b0;
  assign clk_five = selected == SEL_FIVE ? clk : 1'b0;

  top_pins_if pins (.clk(clk_default));
  cedar_mem_if mem (.clk_i(clk_default));
  cedar_spi_if spi (.clk_i(clk_default));
  top_pins_if pins_alt (.clk(clk_alt));
  cedar_mem_if mem_alt (.clk_i(clk_alt));
  cedar_spi_if spi_alt (.clk_i(clk_alt));
  top_pins_if pins_one (.clk(clk_one));
  cedar_mem_if mem_one (.clk_i(clk_one));
  cedar_spi_if spi_one (.clk_i(clk_one));
  top_pins_if pins_five (.clk(clk_five));
  cedar_mem_if mem_five (.clk_i(clk_five));
  cedar_spi_if spi_five (.clk_i(clk_five));
  cedar_reg_if regs[REG_BLOCKS] (.clk_i(clk_default));
  cedar_reg_if reg_alt[REG_BLOCKS] (.clk_i(clk_alt));
  cedar_reg_if reg_one[REG_BLOCKS] (.clk_i(clk_one));
  cedar_reg_if reg_five[REG_BLOCKS] (.clk_i(clk_five));

  cedar_pkg::reg_req_t reg_req;
  cedar_pkg::reg_rsp_t reg_rsp;
  cedar_pkg::reg_req_t blk_req [REG_BLOCKS];
  cedar_pkg::reg_rsp_t blk_rsp [REG_BLOCKS];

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
      .clk_i    (clk_default),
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


  cedar_pkg::reg_req_t reg_req_alt;
  cedar_pkg::reg_rsp_t reg_rsp_alt;
  cedar_pkg::reg_req_t blk_req_alt [REG_BLOCKS];
  cedar_pkg::reg_rsp_t blk_rsp_alt [REG_BLOCKS];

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
      .spi_sdio_i     (spi_alt.sdio_s),
      .reg_sel_o      (reg_req_alt.sel),
      .reg_enable_o   (reg_req_alt.enable),
      .reg_write_o    (reg_req_alt.write),
      .reg_addr_o     (reg_req_alt.addr),
      .reg_wdata_o    (reg_req_alt.wdata),
      .reg_ready_i    (reg_rsp_alt.ready),
      .reg_rdata_i    (reg_rsp_alt.rdata),
      .reg_slverr_i   (reg_rsp_alt.slverr)
  );

  cedar_reg_decoder #(
      .BLOCKS   (REG_BLOCKS),
      .reg_req_t(cedar_pkg::reg_req_t),
      .reg_rsp_t(cedar_pkg::reg_rsp_t)
  ) u_reg_decoder_alt (
      .clk_i    (clk_alt),
      .rst_ni   (pins_alt.rst_n),
      .reg_req_i(reg_req_alt),
      .reg_rsp_o(reg_rsp_alt),
      .blk_req_o(blk_req_alt),
      .blk_rsp_i(blk_rsp_alt)
  );

  for (genvar block = 0; block < REG_BLOCKS; block++) begin : gen_reg_alt
    assign reg_alt[block].sel = blk_req_alt[block].sel;
    assign reg_alt[block].enable = blk_req_alt[block].enable;
    assign reg_alt[block].write = blk_req_alt[block].write;
    assign reg_alt[block].addr = blk_req_alt[block].addr;
    assign reg_alt[block].wdata = blk_req_alt[block].wdata;
    assign blk_rsp_alt[block].ready = reg_alt[block].ready;
    assign blk_rsp_alt[block].rdata = reg_alt[block].rdata;
    assign blk_rsp_alt[block].slverr = reg_alt[block].slverr;
  end


  cedar_pkg::reg_req_t reg_req_one;
  cedar_pkg::reg_rsp_t reg_rsp_one;
  cedar_pkg::reg_req_t blk_req_one [REG_BLOCKS];
  cedar_pkg::reg_rsp_t blk_rsp_one [REG_BLOCKS];

  cedar_daq #(
      .CFG(CFG_ONE)
  ) dut_one (
      .clk_i          (clk_one),
      .rst_ni         (pins_one.rst_n),
      .doorbell_i     (pins_one.doorbell),
      .reply_irq_o    (pins_one.reply_irq),
      .block_irq_o    (pins_one.block_irq),
      .sample_strobe_o(pins_one.sample_strobe),
      .sample_i       (pins_one.sample[cedar_pkg::SAMPLE_W*CFG_ONE.channels-1:0]),
      .mem_req_o      (mem_one.req),
      .mem_we_o       (mem_one.we),
      .mem_addr_o     (mem_one.addr),
      .mem_wdata_o    (mem_one.wdata),
      .mem_gnt_i      (mem_one.gnt),
      .mem_rvalid_i   (mem_one.rvalid),
      .mem_rdata_i    (mem_one.rdata),
      .spi_sclk_o     (spi_one.sclk),
      .spi_cs_no      (spi_one.cs_n),
      .spi_sdio_o     (spi_one.sdio_m),
      .spi_sdio_oe_o  (spi_one.sdio_oe),
      .spi_sdio_i     (spi_one.sdio_s),
      .reg_sel_o      (reg_req_one.sel),
      .reg_enable_o   (reg_req_one.enable),
      .reg_write_o    (reg_req_one.write),
      .reg_addr_o     (reg_req_one.addr),
      .reg_wdata_o    (reg_req_one.wdata),
      .reg_ready_i    (reg_rsp_one.ready),
      .reg_rdata_i    (reg_rsp_one.rdata),
      .reg_slverr_i   (reg_rsp_one.slverr)
  );

  cedar_reg_decoder #(
      .BLOCKS   (REG_BLOCKS),
      .reg_req_t(cedar_pkg::reg_req_t),
      .reg_rsp_t(cedar_pkg::reg_rsp_t)
  ) u_reg_decoder_one (
      .clk_i    (clk_one),
      .rst_ni   (pins_one.rst_n),
      .reg_req_i(reg_req_one),
      .reg_rsp_o(reg_rsp_one),
      .blk_req_o(blk_req_one),
      .blk_rsp_i(blk_rsp_one)
  );

  for (genvar block = 0; block < REG_BLOCKS; block++) begin : gen_reg_one
    assign reg_one[block].sel = blk_req_one[block].sel;
    assign reg_one[block].enable = blk_req_one[block].enable;
    assign reg_one[block].write = blk_req_one[block].write;
    assign reg_one[block].addr = blk_req_one[block].addr;
    assign reg_one[block].wdata = blk_req_one[block].wdata;
    assign blk_rsp_one[block].ready = reg_one[block].ready;
    assign blk_rsp_one[block].rdata = reg_one[block].rdata;
    assign blk_rsp_one[block].slverr = reg_one[block].slverr;
  end


  cedar_pkg::reg_req_t reg_req_five;
  cedar_pkg::reg_rsp_t reg_rsp_five;
  cedar_pkg::reg_req_t blk_req_five [REG_BLOCKS];
  cedar_pkg::reg_rsp_t blk_rsp_five [REG_BLOCKS];

  cedar_daq #(
      .CFG(CFG_FIVE)
  ) dut_five (
      .clk_i          (clk_five),
      .rst_ni         (pins_five.rst_n),
      .doorbell_i     (pins_five.doorbell),
      .reply_irq_o    (pins_five.reply_irq),
      .block_irq_o    (pins_five.block_irq),
      .sample_strobe_o(pins_five.sample_strobe),
      .sample_i       (pins_five.sample[cedar_pkg::SAMPLE_W*CFG_FIVE.channels-1:0]),
      .mem_req_o      (mem_five.req),
      .mem_we_o       (mem_five.we),
      .mem_addr_o     (mem_five.addr),
      .mem_wdata_o    (mem_five.wdata),
      .mem_gnt_i      (mem_five.gnt),
      .mem_rvalid_i   (mem_five.rvalid),
      .mem_rdata_i    (mem_five.rdata),
      .spi_sclk_o     (spi_five.sclk),
      .spi_cs_no      (spi_five.cs_n),
      .spi_sdio_o     (spi_five.sdio_m),
      .spi_sdio_oe_o  (spi_five.sdio_oe),
      .spi_sdio_i     (spi_five.sdio_s),
      .reg_sel_o      (reg_req_five.sel),
      .reg_enable_o   (reg_req_five.enable),
      .reg_write_o    (reg_req_five.write),
      .reg_addr_o     (reg_req_five.addr),
      .reg_wdata_o    (reg_req_five.wdata),
      .reg_ready_i    (reg_rsp_five.ready),
      .reg_rdata_i    (reg_rsp_five.rdata),
      .reg_slverr_i   (reg_rsp_five.slverr)
  );

  cedar_reg_decoder #(
      .BLOCKS   (REG_BLOCKS),
      .reg_req_t(cedar_pkg::reg_req_t),
      .reg_rsp_t(cedar_pkg::reg_rsp_t)
  ) u_reg_decoder_five (
      .clk_i    (clk_five),
      .rst_ni   (pins_five.rst_n),
      .reg_req_i(reg_req_five),
      .reg_rsp_o(reg_rsp_five),
      .blk_req_o(blk_req_five),
      .blk_rsp_i(blk_rsp_five)
  );

  for (genvar block = 0; block < REG_BLOCKS; block++) begin : gen_reg_five
    assign reg_five[block].sel = blk_req_five[block].sel;
    assign reg_five[block].enable = blk_req_five[block].enable;
    assign reg_five[block].write = blk_req_five[block].write;
    assign reg_five[block].addr = blk_req_five[block].addr;
    assign reg_five[block].wdata = blk_req_five[block].wdata;
    assign blk_rsp_five[block].ready = reg_five[block].ready;
    assign blk_rsp_five[block].rdata = reg_five[block].rdata;
    assign blk_rsp_five[block].slverr = reg_five[block].slverr;
  end


  // +rtl_asserts_off leaves only the bench's procedural checks (scoreboard, models, SRAM and
  // SPI part checks): it shows what the bench finds without the design's own assertions.
  initial begin
    if ($test$plusargs("rtl_asserts_off")) $assertoff;
  end

  // Bench-side presets of the selected chip's counters (see cedar_daq_checks), requested by
  // the tests through top_tb_pkg and applied between clock edges.
  always @(negedge clk) begin
    top_tb_pkg::preset_t request;
    while (top_tb_pkg::preset_queue.size() != 0) begin
      request = top_tb_pkg::preset_queue.pop_front();
      case (selected)
        SEL_ALT:  dut_alt.u_bench_checks.preset(request, top_tb_pkg::preset_before);
        SEL_ONE:  dut_one.u_bench_checks.preset(request, top_tb_pkg::preset_before);
        SEL_FIVE: dut_five.u_bench_checks.preset(request, top_tb_pkg::preset_before);
        default:  dut.u_bench_checks.preset(request, top_tb_pkg::preset_before);
      endcase
    end
  end

  // An unused instance sits in reset with its inputs idle.
  task automatic idle_chip(virtual top_pins_if idle_pins, virtual cedar_mem_if idle_mem,
                           virtual cedar_spi_if idle_spi);
    idle_pins.rst_n = 1'b0;
    idle_pins.doorbell = 1'b0;
    idle_pins.sample = '0;
    idle_mem.gnt = 1'b0;
    idle_mem.rvalid = 1'b0;
    idle_mem.rdata = '0;
    idle_spi.sdio_s = 1'b1;
  endtask

  initial begin
    top_tb_pkg::top_tests tests;
    #0;
    if (selected != SEL_DEFAULT) idle_chip(pins, mem, spi);
    if (selected != SEL_ALT) idle_chip(pins_alt, mem_alt, spi_alt);
    if (selected != SEL_ONE) idle_chip(pins_one, mem_one, spi_one);
    if (selected != SEL_FIVE) idle_chip(pins_five, mem_five, spi_five);
    case (selected)
      SEL_ALT: tests = new(CFG_ALT, pins_alt, mem_alt, spi_alt, reg_alt[0], reg_alt[1], reg_alt[2]);
      SEL_ONE: tests = new(CFG_ONE, pins_one, mem_one, spi_one, reg_one[0], reg_one[1], reg_one[2]);
      SEL_FIVE:
      tests = new(CFG_FIVE, pins_five, mem_five, spi_five, reg_five[0], reg_five[1], reg_five[2]);
      default: tests = new(CFG, pins, mem, spi, regs[0], regs[1], regs[2]);
    endcase
    tests.run();
    $finish;
  end
endmodule
