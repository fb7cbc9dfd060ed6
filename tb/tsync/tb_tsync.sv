// tb_tsync: cedar_tsync alone: a time-pulse source with edges at any real-time offset inside
// the clock period, the sample strobe by the timestamp rule, the register master, the SRAM
// model withholding grant at random and the block consumer; expected values from the C model.
module tb_tsync;
  import cedar_pkg::*;
  import cedar_tb_pkg::*;
  import cedar_tsync_pkg::*;
  import tb_tsync_pkg::*;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  tsync_if tif (.clk_i(clk));
  cedar_mem_if port_if (.clk_i(clk));

  mem_req_t mem_req;
  mem_rsp_t mem_rsp;

  cedar_tsync #(
      .CFG      (TB_CFG),
      .req_t    (mem_req_t),
      .rsp_t    (mem_rsp_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (tif.rst_n),
      .time_pulse_i   (tif.time_pulse),
      .sample_strobe_i(tif.sample_strobe),
      .reg_req_i      (tif.reg_req),
      .reg_rsp_o      (tif.reg_rsp),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .irq_o          (tif.irq),
      .mission_time_o (tif.mission_time)
  );

  assign tif.rst_sync_n = u_dut.rst_sync_n;
  assign tif.rec_valid = u_dut.rec_valid;
  assign tif.rec_ready = u_dut.rec_ready;

  assign port_if.req = mem_req.req;
  assign port_if.we = mem_req.we;
  assign port_if.addr = mem_req.addr;
  assign port_if.wdata = mem_req.wdata;
  assign mem_rsp.gnt = port_if.gnt;
  assign mem_rsp.rvalid = port_if.rvalid;
  assign mem_rsp.rdata = port_if.rdata;

  initial begin
    int unsigned seed;
    string test_name;
    tsync_env env;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    env = new(tif, port_if, seed);
    env.run_test(test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
