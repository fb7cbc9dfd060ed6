// tb_coinc: bench of cedar_coinc. Two instances are built, the default configuration (16
// channels) and a five-channel one with another memory map, a two-block ring and the smallest
// record FIFO; +cfg=small selects the second, and the other instance gets no clock. The test
// is chosen with +test=<name>, the stimulus with +seed=N.
module tb_coinc;
  timeunit 1ns; timeprecision 1ps;

  localparam cedar_coinc_pkg::coinc_cfg_t CFG = cedar_coinc_pkg::COINC_CFG_DEFAULT;
  localparam cedar_coinc_pkg::coinc_cfg_t CFG_SMALL = '{
      channels: 5'd5,
      ctrl_base: 24'h00_0200,
      ring_base: 24'h01_0000,
      ring_blocks: 9'd2,
      poll_interval: 16'd13,
      irq_pulse_cycles: 8'd1,
      flush_timeout: 32'd0,
      fifo_depth: 6'd8
  };

  logic clk = 1'b0;
  logic use_small;
  logic clk_default;
  logic clk_small;

  always #(tb_coinc_pkg::CLK_PERIOD / 2) clk = ~clk;

  initial use_small = $test$plusargs("cfg=small");
  assign clk_default = use_small ? 1'b0 : clk;
  assign clk_small   = use_small ? clk : 1'b0;

  coinc_pins_if pins (.clk(clk_default));
  cedar_mem_if mem (.clk_i(clk_default));
  cedar_reg_if regs (.clk_i(clk_default));
  coinc_pins_if pins_small (.clk(clk_small));
  cedar_mem_if mem_small (.clk_i(clk_small));
  cedar_reg_if regs_small (.clk_i(clk_small));

  cedar_pkg::reg_req_t reg_req;
  cedar_pkg::reg_rsp_t reg_rsp;
  cedar_pkg::reg_req_t reg_req_small;
  cedar_pkg::reg_rsp_t reg_rsp_small;
  cedar_pkg::mem_req_t mem_req;
  cedar_pkg::mem_rsp_t mem_rsp;
  cedar_pkg::mem_req_t mem_req_small;
  cedar_pkg::mem_rsp_t mem_rsp_small;

  cedar_coinc #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk_default),
      .rst_ni         (pins.rst_n),
      .sample_strobe_i(pins.sample_strobe),
      .sample_i       (pins.sample[cedar_pkg::SAMPLE_W*CFG.channels-1:0]),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .irq_o          (pins.block_irq),
      .trigger_o      (pins.trigger),
      .trigger_term_o (pins.trigger_term)
  );

  cedar_coinc #(
      .CFG(CFG_SMALL)
  ) dut_small (
      .clk_i          (clk_small),
      .rst_ni         (pins_small.rst_n),
      .sample_strobe_i(pins_small.sample_strobe),
      .sample_i       (pins_small.sample[cedar_pkg::SAMPLE_W*CFG_SMALL.channels-1:0]),
      .reg_req_i      (reg_req_small),
      .reg_rsp_o      (reg_rsp_small),
      .mem_req_o      (mem_req_small),
      .mem_rsp_i      (mem_rsp_small),
      .irq_o          (pins_small.block_irq),
      .trigger_o      (pins_small.trigger),
      .trigger_term_o (pins_small.trigger_term)
  );

  assign reg_req.sel = regs.sel;
  assign reg_req.enable = regs.enable;
  assign reg_req.write = regs.write;
  assign reg_req.addr = regs.addr;
  assign reg_req.wdata = regs.wdata;
  assign regs.ready = reg_rsp.ready;
  assign regs.rdata = reg_rsp.rdata;
  assign regs.slverr = reg_rsp.slverr;
  assign reg_req_small.sel = regs_small.sel;
  assign reg_req_small.enable = regs_small.enable;
  assign reg_req_small.write = regs_small.write;
  assign reg_req_small.addr = regs_small.addr;
  assign reg_req_small.wdata = regs_small.wdata;
  assign regs_small.ready = reg_rsp_small.ready;
  assign regs_small.rdata = reg_rsp_small.rdata;
  assign regs_small.slverr = reg_rsp_small.slverr;

  assign mem.req = mem_req.req;
  assign mem.we = mem_req.we;
  assign mem.addr = mem_req.addr;
  assign mem.wdata = mem_req.wdata;
  assign mem_rsp.gnt = mem.gnt;
  assign mem_rsp.rvalid = mem.rvalid;
  assign mem_rsp.rdata = mem.rdata;
  assign mem_small.req = mem_req_small.req;
  assign mem_small.we = mem_req_small.we;
  assign mem_small.addr = mem_req_small.addr;
  assign mem_small.wdata = mem_req_small.wdata;
  assign mem_rsp_small.gnt = mem_small.gnt;
  assign mem_rsp_small.rvalid = mem_small.rvalid;
  assign mem_rsp_small.rdata = mem_small.rdata;

  // Fields of the packed configuration go through typed locals: Verilator 5.052 passes a
  // packed-struct field to a constructor argument without masking it to its width.
  initial begin
    tb_coinc_pkg::coinc_tests tests;
    int unsigned channels;
    int unsigned ring_blocks;
    cedar_tb_pkg::cedar_addr_t ring_base;
    cedar_tb_pkg::cedar_addr_t ctrl_base;
    if (use_small) begin
      pins.rst_n = 1'b0;
      pins.sample_strobe = 1'b0;
      pins.sample = '0;
      regs.sel = 1'b0;
      regs.enable = 1'b0;
      mem.gnt = 1'b0;
      mem.rvalid = 1'b0;
      mem.rdata = '0;
      channels = CFG_SMALL.channels;
      ring_blocks = CFG_SMALL.ring_blocks;
      ring_base = CFG_SMALL.ring_base;
      ctrl_base = CFG_SMALL.ctrl_base;
      tests = new(channels, ring_blocks, ring_base, ctrl_base, pins_small, mem_small, regs_small);
    end else begin
      pins_small.rst_n = 1'b0;
      pins_small.sample_strobe = 1'b0;
      pins_small.sample = '0;
      regs_small.sel = 1'b0;
      regs_small.enable = 1'b0;
      mem_small.gnt = 1'b0;
      mem_small.rvalid = 1'b0;
      mem_small.rdata = '0;
      channels = CFG.channels;
      ring_blocks = CFG.ring_blocks;
      ring_base = CFG.ring_base;
      ctrl_base = CFG.ctrl_base;
      tests = new(channels, ring_blocks, ring_base, ctrl_base, pins, mem, regs);
    end
    tests.run();
  end
endmodule
