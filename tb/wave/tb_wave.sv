// tb_wave: bench of cedar_wave. Two instances are built, the default configuration (16
// channels) and a one-channel one with another memory map, a two-block ring and the
// deeper word FIFO; +cfg=one selects the second, and the other instance gets no clock.
// The test is chosen with +test=<name>, the stimulus with +seed=N.
module tb_wave;
  timeunit 1ns; timeprecision 1ps;

  localparam cedar_wave_pkg::wave_cfg_t CFG = cedar_wave_pkg::WAVE_CFG_DEFAULT;
  localparam cedar_wave_pkg::wave_cfg_t CFG_ONE = '{
      channels: 5'd1,
      ctrl_base: 24'h00_0100,
      ring_base: 24'h00_8000,
      ring_blocks: 9'd2,
      poll_interval: 16'd17,
      irq_pulse_cycles: 8'd1,
      flush_timeout: 32'd0,
      fifo_words: 10'd512
  };
  localparam realtime CLK_PERIOD = 2.5ns;

  logic clk = 1'b0;
  logic use_one;
  logic clk_default;
  logic clk_one;

  always #(CLK_PERIOD / 2) clk = ~clk;

  initial use_one = $test$plusargs("cfg=one");
  assign clk_default = use_one ? 1'b0 : clk;
  assign clk_one = use_one ? clk : 1'b0;

  wave_pins_if pins (.clk(clk_default));
  cedar_mem_if mem (.clk_i(clk_default));
  cedar_reg_if regs (.clk_i(clk_default));
  wave_hook_if hook (.clk(clk_default));
  wave_pins_if pins_one (.clk(clk_one));
  cedar_mem_if mem_one (.clk_i(clk_one));
  cedar_reg_if regs_one (.clk_i(clk_one));
  wave_hook_if hook_one (.clk(clk_one));

  cedar_pkg::reg_req_t reg_req;
  cedar_pkg::reg_rsp_t reg_rsp;
  cedar_pkg::reg_req_t reg_req_one;
  cedar_pkg::reg_rsp_t reg_rsp_one;
  cedar_pkg::mem_req_t mem_req;
  cedar_pkg::mem_rsp_t mem_rsp;
  cedar_pkg::mem_req_t mem_req_one;
  cedar_pkg::mem_rsp_t mem_rsp_one;

  cedar_wave #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk_default),
      .rst_ni         (pins.rst_n),
      .sample_strobe_i(pins.sample_strobe),
      .sample_i       (pins.sample[cedar_pkg::SAMPLE_W*CFG.channels-1:0]),
      .trigger_i      (pins.trigger),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .irq_o          (pins.block_irq)
  );

  cedar_wave #(
      .CFG(CFG_ONE)
  ) dut_one (
      .clk_i          (clk_one),
      .rst_ni         (pins_one.rst_n),
      .sample_strobe_i(pins_one.sample_strobe),
      .sample_i       (pins_one.sample[cedar_pkg::SAMPLE_W*CFG_ONE.channels-1:0]),
      .trigger_i      (pins_one.trigger),
      .reg_req_i      (reg_req_one),
      .reg_rsp_o      (reg_rsp_one),
      .mem_req_o      (mem_req_one),
      .mem_rsp_i      (mem_rsp_one),
      .irq_o          (pins_one.block_irq)
  );

  assign reg_req.sel = regs.sel;
  assign reg_req.enable = regs.enable;
  assign reg_req.write = regs.write;
  assign reg_req.addr = regs.addr;
  assign reg_req.wdata = regs.wdata;
  assign regs.ready = reg_rsp.ready;
  assign regs.rdata = reg_rsp.rdata;
  assign regs.slverr = reg_rsp.slverr;
  assign reg_req_one.sel = regs_one.sel;
  assign reg_req_one.enable = regs_one.enable;
  assign reg_req_one.write = regs_one.write;
  assign reg_req_one.addr = regs_one.addr;
  assign reg_req_one.wdata = regs_one.wdata;
  assign regs_one.ready = reg_rsp_one.ready;
  assign regs_one.rdata = reg_rsp_one.rdata;
  assign regs_one.slverr = reg_rsp_one.slverr;

  assign mem.req = mem_req.req;
  assign mem.we = mem_req.we;
  assign mem.addr = mem_req.addr;
  assign mem.wdata = mem_req.wdata;
  assign mem_rsp.gnt = mem.gnt;
  assign mem_rsp.rvalid = mem.rvalid;
  assign mem_rsp.rdata = mem.rdata;
  assign mem_one.req = mem_req_one.req;
  assign mem_one.we = mem_req_one.we;
  assign mem_one.addr = mem_req_one.addr;
  assign mem_one.wdata = mem_req_one.wdata;
  assign mem_rsp_one.gnt = mem_one.gnt;
  assign mem_rsp_one.rvalid = mem_one.rvalid;
  assign mem_rsp_one.rdata = mem_one.rdata;

  // The ring-state registers behind STATUS (the bench's only look inside the block).
  assign hook.ring_state[0] = dut.u_ctrl.ring_state_o[0];
  assign hook.ring_state[1] = dut.u_ctrl.ring_state_o[1];
  assign hook_one.ring_state[0] = dut_one.u_ctrl.ring_state_o[0];
  assign hook_one.ring_state[1] = dut_one.u_ctrl.ring_state_o[1];

  // Fields of the packed configuration go through typed locals: Verilator 5.052 passes a
  // packed-struct field to a constructor argument without masking it to its width.
  initial begin
    wave_tb_pkg::wave_tests tests;
    int unsigned channels;
    int unsigned ring_blocks;
    cedar_tb_pkg::cedar_addr_t ring_base;
    cedar_tb_pkg::cedar_addr_t ctrl_base;
    int unsigned irq_cycles;
    if (use_one) begin
      pins.rst_n = 1'b0;
      pins.sample_strobe = 1'b0;
      pins.sample = '0;
      pins.trigger = 1'b0;
      regs.sel = 1'b0;
      regs.enable = 1'b0;
      mem.gnt = 1'b0;
      mem.rvalid = 1'b0;
      mem.rdata = '0;
      channels = CFG_ONE.channels;
      ring_blocks = CFG_ONE.ring_blocks;
      ring_base = CFG_ONE.ring_base;
      ctrl_base = CFG_ONE.ctrl_base;
      irq_cycles = CFG_ONE.irq_pulse_cycles;
      tests = new(
          channels,
          ring_blocks,
          ring_base,
          ctrl_base,
          irq_cycles,
          pins_one,
          mem_one,
          regs_one,
          hook_one
      );
    end else begin
      pins_one.rst_n = 1'b0;
      pins_one.sample_strobe = 1'b0;
      pins_one.sample = '0;
      pins_one.trigger = 1'b0;
      regs_one.sel = 1'b0;
      regs_one.enable = 1'b0;
      mem_one.gnt = 1'b0;
      mem_one.rvalid = 1'b0;
      mem_one.rdata = '0;
      channels = CFG.channels;
      ring_blocks = CFG.ring_blocks;
      ring_base = CFG.ring_base;
      ctrl_base = CFG.ctrl_base;
      irq_cycles = CFG.irq_pulse_cycles;
      tests = new(channels, ring_blocks, ring_base, ctrl_base, irq_cycles, pins, mem, regs, hook);
    end
    tests.run();
    $finish;
  end
endmodule
