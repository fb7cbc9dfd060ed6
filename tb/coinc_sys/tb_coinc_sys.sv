// tb_coinc_sys: cedar_coinc and cedar_wave on one sample bus, one strobe and one reset, each
// with its own register port, memory port and SRAM model; cedar_coinc's trigger_o drives
// cedar_wave's trigger_i. The coincidence bench's environment drives the pins.
module tb_coinc_sys;
  timeunit 1ns; timeprecision 1ps;

  localparam cedar_coinc_pkg::coinc_cfg_t COINC_CFG = cedar_coinc_pkg::COINC_CFG_DEFAULT;
  localparam cedar_wave_pkg::wave_cfg_t WAVE_CFG = cedar_wave_pkg::WAVE_CFG_DEFAULT;

  logic clk = 1'b0;
  always #(tb_coinc_pkg::CLK_PERIOD / 2) clk = ~clk;

  coinc_pins_if pins (.clk(clk));
  cedar_mem_if mem (.clk_i(clk));
  cedar_reg_if regs (.clk_i(clk));
  wave_pins_if wave_pins (.clk(clk));
  cedar_mem_if wave_mem (.clk_i(clk));
  cedar_reg_if wave_regs (.clk_i(clk));
  wave_hook_if wave_hook (.clk(clk));

  cedar_pkg::reg_req_t reg_req;
  cedar_pkg::reg_rsp_t reg_rsp;
  cedar_pkg::mem_req_t mem_req;
  cedar_pkg::mem_rsp_t mem_rsp;
  cedar_pkg::reg_req_t wave_reg_req;
  cedar_pkg::reg_rsp_t wave_reg_rsp;
  cedar_pkg::mem_req_t wave_req;
  cedar_pkg::mem_rsp_t wave_rsp;

  cedar_coinc #(
      .CFG(COINC_CFG)
  ) u_coinc (
      .clk_i          (clk),
      .rst_ni         (pins.rst_n),
      .sample_strobe_i(pins.sample_strobe),
      .sample_i       (pins.sample[cedar_pkg::SAMPLE_W*COINC_CFG.channels-1:0]),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .irq_o          (pins.block_irq),
      .trigger_o      (pins.trigger),
      .trigger_term_o (pins.trigger_term)
  );

  cedar_wave #(
      .CFG(WAVE_CFG)
  ) u_wave (
      .clk_i          (clk),
      .rst_ni         (pins.rst_n),
      .sample_strobe_i(pins.sample_strobe),
      .sample_i       (pins.sample[cedar_pkg::SAMPLE_W*WAVE_CFG.channels-1:0]),
      .trigger_i      (pins.trigger),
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
  assign wave_pins.trigger = pins.trigger;

  assign reg_req.sel = regs.sel;
  assign reg_req.enable = regs.enable;
  assign reg_req.write = regs.write;
  assign reg_req.addr = regs.addr;
  assign reg_req.wdata = regs.wdata;
  assign regs.ready = reg_rsp.ready;
  assign regs.rdata = reg_rsp.rdata;
  assign regs.slverr = reg_rsp.slverr;
  assign wave_reg_req.sel = wave_regs.sel;
  assign wave_reg_req.enable = wave_regs.enable;
  assign wave_reg_req.write = wave_regs.write;
  assign wave_reg_req.addr = wave_regs.addr;
  assign wave_reg_req.wdata = wave_regs.wdata;
  assign wave_regs.ready = wave_reg_rsp.ready;
  assign wave_regs.rdata = wave_reg_rsp.rdata;
  assign wave_regs.slverr = wave_reg_rsp.slverr;

  assign mem.req = mem_req.req;
  assign mem.we = mem_req.we;
  assign mem.addr = mem_req.addr;
  assign mem.wdata = mem_req.wdata;
  assign mem_rsp.gnt = mem.gnt;
  assign mem_rsp.rvalid = mem.rvalid;
  assign mem_rsp.rdata = mem.rdata;
  assign wave_mem.req = wave_req.req;
  assign wave_mem.we = wave_req.we;
  assign wave_mem.addr = wave_req.addr;
  assign wave_mem.wdata = wave_req.wdata;
  assign wave_rsp.gnt = wave_mem.gnt;
  assign wave_rsp.rvalid = wave_mem.rvalid;
  assign wave_rsp.rdata = wave_mem.rdata;

  assign wave_hook.ring_state[0] = u_wave.u_ctrl.ring_state_o[0];
  assign wave_hook.ring_state[1] = u_wave.u_ctrl.ring_state_o[1];

  // Fields of the packed configurations go through typed locals (Verilator 5.052 passes a
  // packed-struct field to a constructor argument without masking it to its width).
  initial begin
    coinc_sys_pkg::coinc_sys_test test;
    int unsigned channels = COINC_CFG.channels;
    cedar_tb_pkg::cedar_addr_t coinc_ring_base = COINC_CFG.ring_base;
    cedar_tb_pkg::cedar_addr_t coinc_ctrl_base = COINC_CFG.ctrl_base;
    int unsigned coinc_ring_blocks = COINC_CFG.ring_blocks;
    cedar_tb_pkg::cedar_addr_t wave_ring_base = WAVE_CFG.ring_base;
    cedar_tb_pkg::cedar_addr_t wave_ctrl_base = WAVE_CFG.ctrl_base;
    int unsigned wave_ring_blocks = WAVE_CFG.ring_blocks;
    int unsigned wave_irq_cycles = WAVE_CFG.irq_pulse_cycles;
    test = new(
        channels,
        coinc_ring_base,
        coinc_ctrl_base,
        coinc_ring_blocks,
        wave_ring_base,
        wave_ctrl_base,
        wave_ring_blocks,
        wave_irq_cycles,
        pins,
        mem,
        regs,
        wave_pins,
        wave_mem,
        wave_regs,
        wave_hook
    );
    test.run();
  end
endmodule
