// tb_wave_sys: cedar_daq and cedar_wave on one sample bus, one strobe (cedar_daq's
// sample_strobe_o drives cedar_wave's sample_strobe_i) and one reset, each with its own
// memory port and SRAM model. cedar_daq's records are checked by the top-level bench's
// environment, cedar_wave's traces by the wave bench's; the test then checks that the
// timestamps of the two blocks agree for the same pulses.
module tb_wave_sys;
  timeunit 1ns; timeprecision 1ps;

  localparam cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT;
  localparam cedar_wave_pkg::wave_cfg_t WAVE_CFG = cedar_wave_pkg::WAVE_CFG_DEFAULT;
  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned REG_BLOCKS = 3;

  logic clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  top_pins_if pins (.clk(clk));
  cedar_mem_if mem (.clk_i(clk));
  cedar_spi_if spi (.clk_i(clk));
  wave_pins_if wave_pins (.clk(clk));
  cedar_mem_if wave_mem (.clk_i(clk));
  cedar_reg_if wave_regs (.clk_i(clk));
  wave_hook_if wave_hook (.clk(clk));

  cedar_reg_if daq_regs[REG_BLOCKS] (.clk_i(clk));

  cedar_pkg::reg_req_t daq_reg_req;
  cedar_pkg::reg_rsp_t daq_reg_rsp;
  cedar_pkg::reg_req_t wave_reg_req;
  cedar_pkg::reg_rsp_t wave_reg_rsp;
  cedar_pkg::mem_req_t wave_req;
  cedar_pkg::mem_rsp_t wave_rsp;

  cedar_daq #(
      .CFG(CFG)
  ) u_daq (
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

  // The test sends no register-access command: cedar_daq's register master sees a port that
  // never answers, and the top-level environment's register-file slave models sit on idle
  // ports of their own.
  assign daq_reg_rsp = '0;

  for (genvar block = 0; block < REG_BLOCKS; block++) begin : gen_reg
    assign daq_regs[block].sel = 1'b0;
    assign daq_regs[block].enable = 1'b0;
    assign daq_regs[block].write = 1'b0;
    assign daq_regs[block].addr = '0;
    assign daq_regs[block].wdata = '0;
  end

  cedar_wave #(
      .CFG(WAVE_CFG)
  ) u_wave (
      .clk_i          (clk),
      .rst_ni         (pins.rst_n),
      .sample_strobe_i(pins.sample_strobe),
      .sample_i       (pins.sample[cedar_pkg::SAMPLE_W*WAVE_CFG.channels-1:0]),
      .trigger_i      (wave_pins.trigger),
      .reg_req_i      (wave_reg_req),
      .reg_rsp_o      (wave_reg_rsp),
      .mem_req_o      (wave_req),
      .mem_rsp_i      (wave_rsp),
      .irq_o          (wave_pins.block_irq)
  );

  // The wave environment watches the shared pins through its own interface.
  assign wave_pins.rst_n = pins.rst_n;
  assign wave_pins.sample_strobe = pins.sample_strobe;
  assign wave_pins.sample = pins.sample;
  assign wave_pins.trigger = 1'b0;

  assign wave_reg_req.sel = wave_regs.sel;
  assign wave_reg_req.enable = wave_regs.enable;
  assign wave_reg_req.write = wave_regs.write;
  assign wave_reg_req.addr = wave_regs.addr;
  assign wave_reg_req.wdata = wave_regs.wdata;
  assign wave_regs.ready = wave_reg_rsp.ready;
  assign wave_regs.rdata = wave_reg_rsp.rdata;
  assign wave_regs.slverr = wave_reg_rsp.slverr;

  assign wave_mem.req = wave_req.req;
  assign wave_mem.we = wave_req.we;
  assign wave_mem.addr = wave_req.addr;
  assign wave_mem.wdata = wave_req.wdata;
  assign wave_rsp.gnt = wave_mem.gnt;
  assign wave_rsp.rvalid = wave_mem.rvalid;
  assign wave_rsp.rdata = wave_mem.rdata;

  assign wave_hook.ring_state[0] = u_wave.u_ctrl.ring_state_o[0];
  assign wave_hook.ring_state[1] = u_wave.u_ctrl.ring_state_o[1];

  initial begin
    wave_sys_pkg::wave_sys_test test;
    test = new(
        CFG,
        WAVE_CFG,
        pins,
        mem,
        spi,
        daq_regs[0],
        daq_regs[1],
        daq_regs[2],
        wave_pins,
        wave_mem,
        wave_regs,
        wave_hook
    );
    test.run();
    $finish;
  end
endmodule
