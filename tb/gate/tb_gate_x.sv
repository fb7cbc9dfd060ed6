// tb_gate_x: cedar_daq's synthesized netlist in Icarus from unknown state. Every flop and the
// RAM macro start unknown; with rst_ni asserted and the inputs at their idle levels, every
// control output must be known (0 or 1) from the first clock edge in reset until the end.
`timescale 1ns / 1ps
module tb_gate_x;
  localparam int unsigned CHANNELS = 16;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 400;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [14*CHANNELS-1:0] sample = '0;
  wire reply_irq;
  wire block_irq;
  wire sample_strobe;
  wire mem_req;
  wire mem_we;
  wire [23:0] mem_addr;
  wire [31:0] mem_wdata;
  wire spi_sclk;
  wire spi_cs_n;
  wire spi_sdio;
  wire spi_sdio_oe;
  wire reg_sel;
  wire reg_enable;
  wire reg_write;
  wire [11:0] reg_addr;
  wire [31:0] reg_wdata;
  integer errors = 0;
  integer cycle = 0;

  always #1.25 clk = ~clk;

  cedar_daq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .doorbell_i     (1'b0),
      .reply_irq_o    (reply_irq),
      .block_irq_o    (block_irq),
      .sample_strobe_o(sample_strobe),
      .sample_i       (sample),
      .mem_req_o      (mem_req),
      .mem_we_o       (mem_we),
      .mem_addr_o     (mem_addr),
      .mem_wdata_o    (mem_wdata),
      .mem_gnt_i      (1'b1),
      .mem_rvalid_i   (1'b0),
      .mem_rdata_i    (32'h0),
      .spi_sclk_o     (spi_sclk),
      .spi_cs_no      (spi_cs_n),
      .spi_sdio_o     (spi_sdio),
      .spi_sdio_oe_o  (spi_sdio_oe),
      .spi_sdio_i     (1'b1),
      .reg_sel_o      (reg_sel),
      .reg_enable_o   (reg_enable),
      .reg_write_o    (reg_write),
      .reg_addr_o     (reg_addr),
      .reg_wdata_o    (reg_wdata),
      .reg_ready_i    (1'b0),
      .reg_rdata_i    (32'h0),
      .reg_slverr_i   (1'b0)
  );

  // The control outputs: interrupts, memory request, register-port select and enable, SPI
  // clock and chip select, SDIO output
  // enable and the sample strobe. Checked just before every rising edge.
  wire [8:0] control = {
    reply_irq,
    block_irq,
    mem_req,
    reg_sel,
    reg_enable,
    spi_sclk,
    spi_cs_n,
    spi_sdio_oe,
    sample_strobe
  };

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle > 1 && ^control === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10)
        $display(
            "tb_gate_x: cycle %0d: control output unknown: irq %b/%b req %b reg %b/%b sclk %b cs_n %b oe %b strobe %b",
            cycle,
            reply_irq,
            block_irq,
            mem_req,
            reg_sel,
            reg_enable,
            spi_sclk,
            spi_cs_n,
            spi_sdio_oe,
            sample_strobe
        );
    end
  end

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    if (cycle < RESET_CYCLES + RUN_CYCLES - 2) begin
      $display("tb_gate_x: FAILED: only %0d cycles checked", cycle);
    end else if (errors != 0) begin
      $display("tb_gate_x: FAILED: %0d cycles with an unknown control output", errors);
    end else begin
      $display("tb_gate_x: %0d cycles checked, %0d in reset, every control output known", cycle,
               RESET_CYCLES);
      $display("TEST PASSED");
    end
    $finish;
  end
endmodule
